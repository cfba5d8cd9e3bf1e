"""Base of the front-end unit tests: builds FeEnv, resets the harness from a random initial
state and offers band start, playback and model helpers."""

from __future__ import annotations

import logging

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, Timer

import acg_model
import acg_model.params as mp
from env.regs import regmap as rm
from env.fe.fe_ctrl import FeCtrl
from env.fe.band_align import stream_offset
from env.fe.fe_env import FeEnv
from env.rf.rf_player_ctrl import RfPlayerCtrl
from env.common.reset_edge import assert_resets
from env.rf.rf_port_seq import RfBlockSeq
from env.common.tb_config import TbConfig

logging.getLogger("cocotb.acg_tb_frontend").setLevel(logging.WARNING)


class FeTestBase(pyuvm.uvm_test):
    """Subclasses set WATCHDOG_CYCLES and write run_body()."""

    WATCHDOG_CYCLES = 2_000_000

    def build_phase(self):
        self.dut = cocotb.top
        self.tb_cfg = TbConfig.from_dut(self.dut)
        self.cfg = self.tb_cfg.cfg
        self.rf_ps = self.tb_cfg.rf_ps[0]
        self.player = RfPlayerCtrl(self.dut, self.cfg["num_ports"])
        self.fe = FeCtrl(self.dut, self.cfg["num_ports"], self.cfg["num_bands"])
        cdb = pyuvm.ConfigDB()
        cdb.set(None, "*", "dut", self.dut)
        cdb.set(None, "*", "tb_cfg", self.tb_cfg)
        cdb.set(None, "*", "rf_ctrl", self.player)
        cdb.set(None, "*", "watchdog_cycles", self.WATCHDOG_CYCLES)
        self.env = FeEnv("env", self)

    async def reset_all(self) -> None:
        dut = self.dut
        dut.test_mode_i.value = 0
        dut.core_hold_i.value = 0
        dut.time_capture_i.value = 0
        await assert_resets([dut.rst_core_ni, dut.rf_rst_ni])
        await Timer(16 * self.rf_ps, "ps")
        dut.rst_core_ni.value = 1
        dut.rf_rst_ni.value = (1 << self.cfg["num_ports"]) - 1
        await Timer(16 * self.rf_ps, "ps")

    async def run_phase(self):
        self.raise_objection()
        try:
            await self.reset_all()
            await self.run_body()
        finally:
            self.drop_objection()

    async def run_body(self):
        raise NotImplementedError

    # ---- Helpers -------------------------------------------------------------------------------
    def frontend(self, fe: dict):
        return acg_model.FrontEnd(port_bits=self.cfg["port_sample_bits"],
                                  comp_bits=self.cfg["sbuf_comp_bits"], **fe)

    async def start_band(self, band: int, port: int, fe: dict, timeout_rf: int = 200) -> None:
        """Apply the configuration and enable the band; it must report running."""
        await self.fe.set_cfg(port, rm.fe_cfg(**fe))
        await self.fe.set_band(band, True, port)
        await self.wait_running(band, True, timeout_rf)

    async def wait_running(self, band: int, level: bool, timeout_rf: int = 200) -> None:
        for _ in range(timeout_rf):
            if self.fe.evt(band).running == level:
                return
            await Timer(self.rf_ps, "ps")
        raise AssertionError(f"band {band}: running did not become {level}")

    async def play(self, port: int, i_codes, q_codes, valid=None, wait_done=True) -> None:
        await RfBlockSeq(f"rf{port}_block", i_codes, q_codes, valid, wait_done).start(
            self.env.rf[port].seqr)

    async def start_and_play(self, band: int, port: int, fe: dict, i_codes, q_codes,
                             valid=None, wait_done: bool = True, min_words=None):
        """Enable the band, play the block, find where the stream began from the start tag and
        give the scoreboard the model's words from there. Returns the model's FeResult."""
        starts = self.env.wr_mon[band].starts
        await self.start_band(band, port, fe)
        task = cocotb.start_soon(self.play(port, i_codes, q_codes, valid))
        d = decim_factor(fe["decim"])
        for _ in range(4000):
            if self.env.wr_mon[band].starts > starts:
                break
            await Timer(16 * self.rf_ps, "ps")
        else:
            stat = self.fe.stat(port)
            raise AssertionError(
                f"band {band}: no start-of-stream word (band running {self.fe.evt(band).running}, "
                f"port {port} running {stat.running}, overflow {stat.fifo_overflow}, "
                f"{self.env.wr_mon[band].count} words seen, {self.player.played(port)} samples "
                f"played)")
        offset = stream_offset(self.fe.stat(port).start_tag, d,
                               self.env.rf[port].driver.played_before)
        if valid is not None:
            i_codes, q_codes = i_codes[valid], q_codes[valid]
        model = self.frontend(fe).run(i_codes[offset:], q_codes[offset:])
        self.env.sb[band].expect(model.words, min_words)
        self.offset = offset
        if wait_done:
            await task
        return model

    async def drain(self, rf_cycles: int = 300) -> None:
        await Timer(rf_cycles * self.rf_ps, "ps")
        await FallingEdge(self.dut.clk_core_o)
        await ClockCycles(self.dut.clk_core_o, 4)


def fe_args(fmt=0, decim=0, shift=8, blank_thr=0, blank_win=0, hist_win=0) -> dict:
    return {"fmt": fmt, "decim": decim, "shift": shift, "blank_thr": blank_thr,
            "blank_win": blank_win, "hist_win": hist_win}


def decim_factor(code: int) -> int:
    return mp.DECIM_FACTORS[code]


