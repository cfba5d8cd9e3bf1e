"""acg_top registers while a quiesce is accepted (registers page, "Quiesced"; integration page,
"Q-Channel"), with acg_qchannel_checker bound:

* the block idle, a request accepted (Q_STOPPED);
* the writes that would give a unit work answer SLVERR and change nothing: BAND_CTRL with
  enable set, CHAN_CMD (a legal START), MCODE_DATA, RING_CTRL with enable set, LOOP_CMD (a
  legal READ), SNAP_CMD with ARM; their status registers (BAND_STATUS, CHAN_CMD_STATUS,
  CHAN_STATE, MCODE_ADDR, RING_STATUS, RING_CTRL, LOOP_CMD_STATUS, SNAP_STATUS, PWR_STATUS)
  keep their values;
* the first refused write raises QACTIVE, which stays high while Q_STOPPED lasts; QACCEPTn
  stays low (the device holds its answer);
* reads and every other write work: FE_CFG, IRQ_ENABLE, staging registers, BAND_CTRL and
  RING_CTRL with enable clear, read back;
* after the withdrawal (Q_RUN) QACTIVE falls (nothing runs), and the same writes are accepted:
  the band runs, the START is done, the loop READ is done, MCODE_ADDR advances, the ring runs.
"""

import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge

from acg_model import loop as lm
from env.regs import dma_regmap as dr
from env.regs import regmap as rm
from env.regs import regs_chan as rc
from env.regs.regs_bus import OKAY, SLVERR
from env.regs.regs_test_base import RegsTestBase
from env.pwr import pwr_regmap as pr
from env.snap import snap_regmap as sr

RING_BASE = 0x0020_0000
SETTLE_CYCLES = 16
CHAN_STARTING = 1
# The accept of an idle block follows the drain, flush and stop steps (power control page).
IDLE_ACCEPT_MAX = 64


@pyuvm.test()
class TopQChannelQuiescedTest(RegsTestBase):
    """Work-starting writes refused in Q_STOPPED, accepted again after Q_EXIT."""

    WATCHDOG_CYCLES = 3_000_000
    SOFT = True

    async def run_body(self):
        self.chan = rc.ChanHost(self.env.regs)
        nch = self.cfg["num_channels"]
        self.chan_no = nch - 1
        cfg, start, shadow = rc.lfsr_channel()
        await self.chan.stage(cfg, start, shadow)
        await self.expect_write(rm.MCODE_ADDR, 5, OKAY, "MCODE_ADDR")
        await self.expect_write(dr.reg(0, dr.BASE_LO), RING_BASE, OKAY, "RING_BASE_LO")
        await ClockCycles(self.dut.clk_core_o, SETTLE_CYCLES)
        assert not self.qactive(), "QACTIVE high with nothing running"
        await self.request()
        await ClockCycles(self.dut.clk_core_o, SETTLE_CYCLES)
        self.check(not self.qactive(), "QACTIVE high in Q_STOPPED before any refused write")
        await self.refused_writes()
        await self.other_accesses()
        await self.hold_stopped(40)
        await self.withdraw()
        await ClockCycles(self.dut.clk_core_o, SETTLE_CYCLES)
        self.check(not self.qactive(), "QACTIVE still high after Q_EXIT with nothing running")
        await self.accepted_writes()

    # ---- Pins ------------------------------------------------------------------------------
    def qactive(self) -> bool:
        return bool(int(self.dut.qactive_o.value))

    def pins(self) -> tuple[int, int]:
        return int(self.dut.qaccept_no.value), int(self.dut.qdeny_o.value)

    async def request(self):
        await FallingEdge(self.dut.clk_core_o)
        self.dut.qreq_ni.value = 0
        for _ in range(IDLE_ACCEPT_MAX):
            await FallingEdge(self.dut.clk_core_o)
            if self.pins() != (1, 0):
                break
        assert self.pins() == (0, 0), f"request with the block idle: pins {self.pins()}"

    async def withdraw(self):
        await FallingEdge(self.dut.clk_core_o)
        self.dut.qreq_ni.value = 1
        for _ in range(8):
            await FallingEdge(self.dut.clk_core_o)
            if self.pins() == (1, 0):
                return
        raise AssertionError(f"no Q_RUN after the withdrawal: pins {self.pins()}")

    async def hold_stopped(self, cycles: int):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_core_o)
            assert self.pins() == (0, 0), f"Q_STOPPED not held: pins {self.pins()}"

    # ---- Q_STOPPED -------------------------------------------------------------------------
    async def snapshot(self) -> dict:
        regs = {"BAND_STATUS": rm.band_reg(0, rm.BAND_STATUS),
                "BAND_CTRL": rm.band_reg(0, rm.BAND_CTRL),
                "CHAN_CMD_STATUS": rm.CHAN_CMD_STATUS,
                "CHAN_STATE": rm.chan_state(self.chan_no // 8),
                "MCODE_ADDR": rm.MCODE_ADDR,
                "RING_STATUS": dr.reg(0, dr.STATUS),
                "RING_CTRL": dr.reg(0, dr.CTRL),
                "LOOP_CMD_STATUS": lm.LOOP_WINDOW + lm.REG_LOOP_CMD_STATUS,
                "SNAP_STATUS": sr.SNAP_STATUS,
                "PWR_STATUS": pr.PWR_STATUS,
                "IRQ_RAW": rm.IRQ_RAW}
        return {name: await self.expect_read(addr, OKAY, name) for name, addr in regs.items()}

    def work_writes(self) -> list:
        return [("BAND_CTRL enable", rm.band_reg(0, rm.BAND_CTRL), rm.band_ctrl(True, 0)),
                ("CHAN_CMD START", rm.CHAN_CMD, rm.chan_cmd(self.chan_no, rm.CHAN_OP_START)),
                ("MCODE_DATA", rm.MCODE_DATA, 0x1234_5678),
                ("RING_CTRL enable", dr.reg(0, dr.CTRL), dr.ctrl_value(4, 1)),
                ("LOOP_CMD READ", lm.LOOP_WINDOW + lm.REG_LOOP_CMD,
                 lm.cmd_word(lm.CMD_READ, self.chan_no)),
                ("SNAP_CMD ARM", sr.SNAP_CMD, sr.CMD_ARM)]

    async def refused_writes(self):
        before = await self.snapshot()
        for k, (name, addr, value) in enumerate(self.work_writes()):
            await self.expect_write(addr, value, SLVERR, f"Q_STOPPED: {name}")
            await ClockCycles(self.dut.clk_core_o, SETTLE_CYCLES)
            self.check(self.qactive(), f"Q_STOPPED: QACTIVE low after the refused {name}")
            self.check(self.pins() == (0, 0), f"Q_STOPPED left after {name}: {self.pins()}")
            after = await self.snapshot()
            for reg, value_before in before.items():
                self.check(after[reg] == value_before, f"Q_STOPPED: {reg} {value_before:#x} -> "
                           f"{after[reg]:#x} after the refused {name}")
        self.report(f"{len(self.work_writes())} work-starting writes refused in Q_STOPPED")

    async def other_accesses(self):
        writes = [("FE_CFG", rm.fe_reg(0, rm.FE_CFG), 0x0012_3480, 0x00FF_FFFF),
                  ("IRQ_ENABLE", rm.IRQ_ENABLE, 0x0000_0106, 0xFFFF_FFFF),
                  ("STG_SHADOW2", rm.stg_shadow(2), 0x0000_0021, 0x37),
                  ("BAND_CTRL disable", rm.band_reg(0, rm.BAND_CTRL), rm.band_ctrl(False, 1),
                   0x31),
                  ("RING_CTRL disable", dr.reg(0, dr.CTRL), dr.ctrl_value(3, 2, False),
                   0xFFFF_1F00),
                  ("LOOP STG_AT_EPOCH", lm.LOOP_WINDOW + lm.REG_STG_AT_EPOCH, 0x0014_000A,
                   0xFFFF_FFFF)]
        for name, addr, value, mask in writes:
            await self.expect_write(addr, value, OKAY, f"Q_STOPPED: {name}")
            got = await self.expect_read(addr, OKAY, name)
            self.check(got == value & mask, f"Q_STOPPED: {name} reads {got:#x}, wrote {value:#x}")
        # Back to the values the accepted writes below expect.
        await self.expect_write(rm.stg_shadow(2), 0, OKAY, "STG_SHADOW2")
        await self.expect_write(rm.fe_reg(0, rm.FE_CFG), rm.FE_CFG_RESET, OKAY, "FE_CFG")
        await self.expect_write(rm.IRQ_ENABLE, 0, OKAY, "IRQ_ENABLE")
        got = await self.expect_read(rm.ID, OKAY, "ID")
        self.check(got == rm.ID_VALUE, f"Q_STOPPED: ID reads {got:#x}")

    # ---- Q_RUN again -----------------------------------------------------------------------
    async def accepted_writes(self):
        regs = self.env.regs
        await self.expect_write(rm.band_reg(0, rm.BAND_CTRL), rm.band_ctrl(True, 0), OKAY,
                                "BAND_CTRL enable")
        status = await regs.poll(rm.band_reg(0, rm.BAND_STATUS), rm.BAND_ST_RUNNING,
                                 rm.BAND_ST_RUNNING, 5000)
        self.check(status == rm.BAND_ST_RUNNING, f"BAND_STATUS {status:#x} after the enable")
        await self.expect_write(rm.band_reg(0, rm.BAND_CTRL), rm.band_ctrl(False, 0), OKAY,
                                "BAND_CTRL disable")
        await regs.poll(rm.band_reg(0, rm.BAND_STATUS), rm.BAND_ST_RUNNING, 0, 5000)
        status = await self.chan.command(self.chan_no, rm.CHAN_OP_START)
        self.check(status == rm.CMD_ST_DONE, f"START in Q_RUN: CHAN_CMD_STATUS {status:#x}")
        state = await self.chan.state(self.chan_no)
        self.check(state == CHAN_STARTING, f"channel state {state} after START")
        await self.chan.command(self.chan_no, rm.CHAN_OP_STOP)
        await self.expect_write(rm.MCODE_DATA, 0x1234_5678, OKAY, "MCODE_DATA")
        got = await self.expect_read(rm.MCODE_ADDR, OKAY, "MCODE_ADDR")
        self.check(got == 6, f"MCODE_ADDR {got:#x} after one data write from word 5")
        await self.expect_write(dr.reg(0, dr.CTRL), dr.ctrl_value(4, 1), OKAY, "RING_CTRL")
        status = await self.expect_read(dr.reg(0, dr.STATUS), OKAY, "RING_STATUS")
        self.check(status == dr.STATUS_RUNNING, f"RING_STATUS {status:#x} after the enable")
        await self.expect_write(dr.reg(0, dr.CTRL), dr.ctrl_value(4, 1, False), OKAY, "ring off")
        await self.expect_write(lm.LOOP_WINDOW + lm.REG_LOOP_CMD,
                                lm.cmd_word(lm.CMD_READ, self.chan_no), OKAY, "LOOP_CMD")
        status = await regs.poll(lm.LOOP_WINDOW + lm.REG_LOOP_CMD_STATUS, lm.STATUS_BUSY, 0,
                                 20_000, 20)
        self.check(status == lm.STATUS_DONE, f"LOOP_CMD_STATUS {status:#x} after READ")
        self.report("the same writes accepted in Q_RUN")
