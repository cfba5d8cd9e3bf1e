"""Base of the sample-buffer unit tests: the cycle driver and checker (SbufDriver), the
watchdog, a reset from a random initial state, and random sample words."""

from __future__ import annotations

import logging

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge

import acg_model
import acg_model.params as mp
from env.common.reset_edge import assert_resets
from env.sbuf.sbuf_driver import SbufDriver
from env.common.watchdog import CycleWatchdog

logging.getLogger("cocotb.acg_tb_sbuf").setLevel(logging.WARNING)


class SbufTestBase(pyuvm.uvm_test):
    """Subclasses set WATCHDOG_CYCLES and write run_body()."""

    WATCHDOG_CYCLES = 400_000
    SEED = 1

    def build_phase(self):
        self.dut = cocotb.top
        name = cocotb.plusargs.get("acg_cfg", "handset")
        self.cfg = dict(mp.CONFIGS[name])
        cdb = pyuvm.ConfigDB()
        cdb.set(None, "*", "dut", self.dut)
        cdb.set(None, "*", "sbuf_cfg", self.cfg)
        cdb.set(None, "*", "seed", self.SEED)
        cdb.set(None, "*", "watchdog_cycles", self.WATCHDOG_CYCLES)
        cdb.set(None, "*", "watchdog_period_ps", int(cocotb.plusargs.get("core_period_ps", 2444)))
        self.drv = SbufDriver("drv", self)
        self.watchdog = CycleWatchdog("watchdog", self)
        self.rng = np.random.default_rng(self.SEED)
        self.lane = self.cfg["lane_samples"]
        self.capacity = 8 * self.cfg["sbuf_words"]
        self.num_ports = self.cfg["num_lanes"] + 2

    def random_words(self, count: int) -> list:
        lim = (1 << (self.cfg["sbuf_comp_bits"] - 1)) - 1
        i = self.rng.integers(-lim, lim + 1, 8 * count)
        q = self.rng.integers(-lim, lim + 1, 8 * count)
        return acg_model.pack_words(i, q, self.cfg["sbuf_comp_bits"])

    async def run_phase(self):
        self.raise_objection()
        dut = self.dut
        for name in ("band_run_i", "wr_valid_i", "wr_sos_i", "wr_word_i", "rd_req_valid_i",
                     "rd_req_i", "rd_rsp_ready_i", "rd_abort_i"):
            getattr(dut, name).value = 0
        await assert_resets([dut.rst_ni])
        await ClockCycles(dut.clk_o, 8)
        await FallingEdge(dut.clk_o)
        dut.rst_ni.value = 1
        await ClockCycles(dut.clk_o, 4)
        try:
            await self.run_body()
        finally:
            self.drop_objection()

    async def run_body(self):
        raise NotImplementedError

    async def wait_written(self, words: int) -> None:
        """Until the driver has written `words` words of the current band start."""
        while self.drv.written < words:
            await ClockCycles(self.dut.clk_o, 16)

    async def wait_idle(self, ports=None, limit: int = 100_000) -> None:
        ports = range(self.num_ports) if ports is None else ports
        for _ in range(limit // 16):
            if all(self.drv.idle(p) for p in ports):
                return
            await ClockCycles(self.dut.clk_o, 16)
        raise AssertionError("read ports did not finish their bursts")
