"""Every protocol checker bound into acg_top fires on a deliberately bad stimulus from the test
side of the interface, chosen by +violation=NAME:

  axil      the register manager changes AWADDR while AWVALID waits: a read is held unanswered
            (RREADY low) first, so the one-access-at-a-time subordinate cannot take the write
            (acg_axil_checker, axil_aw_stable)
  axi       the memory answers a write that never happened (acg_axi_checker,
            axi_b_after_write)
  qchannel  the controller withdraws QREQn before any answer (acg_qchannel_checker,
            qchan_req_held_until_answer)
  rfport    a 2-bit converter code with an unused low pin set, in a build whose bind declares
            2-bit codes on the 4-bit ports (acg_rfport_checker, rfport_i_code_legal)

The test expects the simulator to stop with a failure; the test list requires the assertion's
name in the log.
"""

import cocotb
import numpy as np
import pyuvm
from cocotb.regression import SimFailure
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from env.common.reset_edge import assert_top_resets
from env.rf.rf_player_ctrl import RfPlayerCtrl
from env.common.tb_config import TbConfig
from env.common.watchdog import CycleWatchdog


class CheckerFiresTest(pyuvm.uvm_test):
    """Drives the harness ports directly: no bus model may repair the violation."""

    def build_phase(self):
        self.dut = cocotb.top
        self.tb_cfg = TbConfig.from_dut(self.dut)
        pyuvm.ConfigDB().set(None, "*", "watchdog_cycles", 200_000)
        pyuvm.ConfigDB().set(None, "*", "watchdog_period_ps", self.tb_cfg.core_ps)
        self.watchdog = CycleWatchdog("watchdog", self)

    def idle_inputs(self):
        dut = self.dut
        for name in dir(dut):
            if name.startswith(("s_axil_", "m_axi_")) and name.endswith("_i"):
                getattr(dut, name).value = 0
        dut.test_mode_i.value = 0
        dut.core_hold_i.value = 0
        dut.time_capture_i.value = 0
        dut.qreq_ni.value = 1

    async def run_phase(self):
        self.raise_objection()
        dut = self.dut
        name = cocotb.plusargs.get("violation")
        ctrl = RfPlayerCtrl(dut, self.tb_cfg.cfg["num_ports"])
        self.idle_inputs()
        await assert_top_resets(dut, 20 * self.tb_cfg.rf_ps[0])
        dut.rst_core_ni.value = 1
        dut.rst_bus_ni.value = 1
        dut.rf_rst_ni.value = (1 << self.tb_cfg.cfg["num_ports"]) - 1
        await ClockCycles(dut.clk_bus_o, 20)
        if name == "axil":
            await FallingEdge(dut.clk_bus_o)
            dut.s_axil_araddr_i.value = 0
            dut.s_axil_arvalid_i.value = 1
            while True:
                # ARREADY may answer ARVALID in the same cycle (it drops again at the edge that
                # takes the read): sample it after the harness's 100 ps output delay, before
                # the rising edge.
                await Timer(200, "ps")
                taken = int(dut.s_axil_arready_o.value)
                await RisingEdge(dut.clk_bus_o)
                if taken:
                    break
            await FallingEdge(dut.clk_bus_o)
            dut.s_axil_arvalid_i.value = 0
            await ClockCycles(dut.clk_bus_o, 4)
            dut.s_axil_awaddr_i.value = 0x1000
            dut.s_axil_awvalid_i.value = 1
            for k in range(1, 40):
                await FallingEdge(dut.clk_bus_o)
                dut.s_axil_awaddr_i.value = 0x1000 + 4 * k
        elif name == "axi":
            await FallingEdge(dut.clk_bus_o)
            dut.m_axi_bvalid_i.value = 1
            await FallingEdge(dut.clk_bus_o)
            dut.m_axi_bvalid_i.value = 0
        elif name == "qchannel":
            await FallingEdge(dut.clk_core_o)
            dut.qreq_ni.value = 0
            await FallingEdge(dut.clk_core_o)
            await FallingEdge(dut.clk_core_o)
            dut.qreq_ni.value = 1
        elif name == "rfport":
            codes = np.array([0b1000, 0b0100, 0b1101], dtype=np.uint8)
            await ctrl.load_entries(0, RfPlayerCtrl.entries_of(codes, codes >> 2 << 2))
            ctrl.set_start(0, True)
            await ctrl.wait_done(0)
        else:
            raise AssertionError(f"unknown violation {name!r}")
        await ClockCycles(dut.clk_bus_o, 50)
        self.drop_objection()
        raise AssertionError(f"the bound checker did not fire on {name}")


@cocotb.test(expect_error=SimFailure)
async def test_top_checker_fires(dut):
    """Run CheckerFiresTest; the bound checker must stop the simulation."""
    await pyuvm.uvm_root().run_test("CheckerFiresTest")
