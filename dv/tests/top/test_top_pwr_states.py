"""acg_top power control without tracking traffic (power control unit page, "Quiesce sequence",
"Reset", "Wake and QACTIVE"; registers page, "Power control (0x07000)"), one case per run
chosen by +case, at the nominal clocks with the Q-Channel checker bound:

* idle: the power window's reset values, read-back and refusals (PWR_CG_EN keeps only the bits
  of present units, RO registers and unlisted offsets answer SLVERR); a quiesce of the idle
  block accepted (PWR_STATUS stopped, accepted bit, no deny reason, PWR_DRAIN_CYCLES small),
  held, withdrawn (PWR_STATUS run); QACTIVE low except from the first register access in
  Q_STOPPED to Q_EXIT (an access while quiesced raises it);
* reset_low: every reset asserted with QREQn low: the device leaves reset in Q_STOPPED (the
  AMBA Low Power Interface Specification's state for that level: QACCEPTn low, QDENY low,
  never leaving it on its own), QACTIVE low until the first access, PWR_STATUS reads state 4,
  a work-starting write answers SLVERR, QACTIVE high after the accesses, other accesses work;
  QREQn raised: Q_RUN 2 to 5 core cycles later, state 0, the write accepted;
* reset_high: every reset asserted with QREQn high: the device is in Q_RUN at every core edge
  from the reset's release (QACCEPTn high, as that specification requires for the level);
* wake: a quiesce accepted, then the core clock stopped: an AXI4-Lite read raises QACTIVE
  (the bus-clock flop) within 8 bus cycles with the core clock stopped, the read is taken on
  the bus and not answered while the clock is stopped; with the clock running again it is
  answered OKAY with the right data; a work-starting write made while the clock is stopped
  answers SLVERR once it runs (still Q_STOPPED); after Q_EXIT QACTIVE falls and the write is
  accepted.
"""

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from env.pwr import pwr_regmap as pr
from env.pwr.qchan_host import QChanHost
from env.regs import regmap as rm
from env.regs.regs_bus import OKAY, SLVERR
from env.regs.regs_test_base import RegsTestBase

IDLE_ACCEPT_CYCLES = 64
WAKE_BUS_CYCLES = 8
HELD_BUS_CYCLES = 200


@pyuvm.test()
class TopPwrStatesTest(RegsTestBase):
    """One power-state case (+case)."""

    WATCHDOG_CYCLES = 2_000_000

    def build_phase(self):
        super().build_phase()
        self.case = cocotb.plusargs.get("case", "idle")

    def connect_phase(self):
        super().connect_phase()
        self.qch = QChanHost(self.dut, self.env.regs, self.tb_cfg.core_ps)

    def drive_idle_inputs(self) -> None:
        super().drive_idle_inputs()
        if self.case == "reset_low":
            self.dut.qreq_ni.value = 0

    async def reset_all(self, cycles: int = 16) -> None:
        watch = cocotb.start_soon(self.watch_reset_exit())
        await super().reset_all(cycles)
        await watch

    async def watch_reset_exit(self) -> None:
        """From the core reset pin's release, the pins at 20 core edges: Q_STOPPED with QREQn
        low, Q_RUN with QREQn high."""
        dut = self.dut
        await RisingEdge(dut.rst_core_ni)
        want = (0, 0) if self.case == "reset_low" else (1, 0)
        for cycle in range(20):
            await FallingEdge(dut.clk_core_o)
            if self.case in ("reset_low", "reset_high"):
                assert self.qch.pins() == want, f"{self.case}: pins (QACCEPTn, QDENY) " \
                    f"{self.qch.pins()} at core edge {cycle} after the reset, expected {want}"

    async def run_body(self):
        await getattr(self, f"case_{self.case}")()

    # ---- Cases -----------------------------------------------------------------------------
    async def case_idle(self):
        nb, nl = self.cfg["num_bands"], self.cfg["num_lanes"]
        st = await self.expect_read(pr.PWR_STATUS, OKAY, "PWR_STATUS")
        live = pr.ST_ACQ_DRAINED | pr.ST_PARKED | pr.ST_LOOP_IDLE | pr.ST_DMA_DRAINED
        self.check(st & pr.STATUS_CHECKED == live, f"PWR_STATUS {st:#x} after the Q_EXIT out "
                   f"of reset: expected state run, no reason, no sticky bit, the drain terms "
                   f"{live:#x} and not blocked")
        for name, addr, value in (("PWR_DRAIN_LIMIT", pr.PWR_DRAIN_LIMIT, pr.DRAIN_LIMIT_RESET),
                                  ("PWR_DRAIN_CYCLES", pr.PWR_DRAIN_CYCLES, 0),
                                  ("PWR_CG_EN", pr.PWR_CG_EN, 0),
                                  ("PWR_QSTOP[0]", pr.qstop(0), 0)):
            got = await self.expect_read(addr, OKAY, name)
            self.check(got == value, f"{name} {got:#x} after reset, expected {value:#x}")
        await self.expect_write(pr.PWR_CG_EN, 0xFFFF_FFFF, OKAY, "PWR_CG_EN")
        got = await self.expect_read(pr.PWR_CG_EN, OKAY, "PWR_CG_EN")
        self.check(got == pr.cg_all(nb, nl), f"PWR_CG_EN reads {got:#x} after writing ones, "
                   f"expected {pr.cg_all(nb, nl):#x}")
        await self.expect_write(pr.PWR_CG_EN, 0, OKAY, "PWR_CG_EN")
        await self.expect_write(pr.PWR_DRAIN_LIMIT, 0x1234, OKAY, "PWR_DRAIN_LIMIT")
        got = await self.expect_read(pr.PWR_DRAIN_LIMIT, OKAY, "PWR_DRAIN_LIMIT")
        self.check(got == 0x1234, f"PWR_DRAIN_LIMIT reads {got:#x}")
        await self.expect_write(pr.PWR_DRAIN_LIMIT, pr.DRAIN_LIMIT_RESET, OKAY, "limit")
        for name, addr in (("PWR_DRAIN_CYCLES", pr.PWR_DRAIN_CYCLES),
                           ("PWR_CYCLES_LO", pr.PWR_CYCLES_LO),
                           ("PWR_GATED_LO[0]", pr.gated_lo(0))):
            await self.expect_write(addr, 1, SLVERR, f"write of RO {name}")
        await self.expect_read(pr.WINDOW + 0xFFC, SLVERR, "unlisted offset 0x07FFC")
        await self.expect_read(pr.gated_lo(nl), SLVERR, f"PWR_GATED_LO[{nl}] (no such lane)")
        await self.core_cycles(16)
        self.check(not self.qch.qactive(), "QACTIVE high with nothing running")
        for k in range(3):
            answer, cycles = await self.qch.request(IDLE_ACCEPT_CYCLES)
            self.check(answer == "accepted", f"idle request {k}: {answer}")
            await self.core_cycles(16)
            self.check(not self.qch.qactive(), "QACTIVE high in Q_STOPPED, block idle, before "
                       "any register access")
            await self.qch.check_status(pr.PWR_STOPPED, pr.DENY_NONE, pr.ST_ACCEPTED, "idle")
            drained = await self.expect_read(pr.PWR_DRAIN_CYCLES, OKAY, "PWR_DRAIN_CYCLES")
            self.check(drained <= cycles, f"PWR_DRAIN_CYCLES {drained}, answer after {cycles}")
            await self.core_cycles(16)
            self.check(self.qch.qactive(), "QACTIVE low in Q_STOPPED after register accesses "
                       "(the wake request of an access while quiesced)")
            await self.hold_pins((0, 0), self.rng.randint(2, 60))
            await self.qch.withdraw()
            await self.qch.check_status(pr.PWR_RUN, pr.DENY_NONE, 0, "idle, Q_RUN")
            self.report(f"idle: request {k} accepted after {cycles} core cycles "
                        f"(PWR_DRAIN_CYCLES {drained})")

    async def hold_pins(self, want, cycles: int) -> None:
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_core_o)
            assert self.qch.pins() == want, f"answer {want} not held: {self.qch.pins()}"

    async def case_reset_low(self):
        await self.hold_pins((0, 0), 40)
        self.check(not self.qch.qactive(), "QACTIVE high out of reset with nothing started")
        st = await self.expect_read(pr.PWR_STATUS, OKAY, "PWR_STATUS")
        self.check(st & pr.STATUS_CHECKED & ~pr.DRAIN_TERMS == pr.PWR_STOPPED,
                   f"PWR_STATUS {st:#x} out of reset with QREQn low")
        got = await self.expect_read(rm.ID, OKAY, "ID")
        self.check(got == rm.ID_VALUE, f"ID {got:#x} in Q_STOPPED")
        await self.expect_write(rm.band_reg(0, rm.BAND_CTRL), rm.band_ctrl(True, 0), SLVERR,
                                "BAND_CTRL enable in Q_STOPPED out of reset")
        await self.core_cycles(16)
        self.check(self.qch.qactive(), "QACTIVE low after accesses and a refused work-starting "
                   "write in Q_STOPPED")
        status = await self.expect_read(rm.band_reg(0, rm.BAND_STATUS), OKAY, "BAND_STATUS")
        self.check(status == 0, f"BAND_STATUS {status:#x} after the refused enable")
        cycles = await self.qch.withdraw()
        self.check(2 <= cycles <= 5, f"Q_RUN {cycles} core cycles after QREQn rose")
        await self.core_cycles(16)
        self.check(not self.qch.qactive(), "QACTIVE high in Q_RUN with nothing running")
        st = await self.expect_read(pr.PWR_STATUS, OKAY, "PWR_STATUS")
        self.check(pr.state(st) == pr.PWR_RUN, f"PWR_STATUS {st:#x} after Q_EXIT")
        await self.expect_write(rm.band_reg(0, rm.BAND_CTRL), rm.band_ctrl(True, 0), OKAY,
                                "BAND_CTRL enable in Q_RUN")
        await self.env.regs.poll(rm.band_reg(0, rm.BAND_STATUS), rm.BAND_ST_RUNNING,
                                 rm.BAND_ST_RUNNING, 20_000)
        await self.expect_write(rm.band_reg(0, rm.BAND_CTRL), rm.band_ctrl(False, 0), OKAY,
                                "BAND_CTRL disable")
        self.report("reset_low: Q_STOPPED out of reset, work refused, Q_RUN after QREQn rose")

    async def case_reset_high(self):
        st = await self.expect_read(pr.PWR_STATUS, OKAY, "PWR_STATUS")
        self.check(pr.state(st) == pr.PWR_RUN, f"PWR_STATUS {st:#x} out of reset, QREQn high")
        answer, cycles = await self.qch.request(IDLE_ACCEPT_CYCLES)
        self.check(answer == "accepted", f"request after reset: {answer}")
        await self.qch.withdraw()
        self.report("reset_high: Q_RUN out of reset")

    async def case_wake(self):
        dut = self.dut
        regs = self.env.regs
        answer, _ = await self.qch.request(IDLE_ACCEPT_CYCLES)
        self.check(answer == "accepted", f"wake: request {answer}")
        await self.core_cycles(8)
        self.check(not self.qch.qactive(), "wake: QACTIVE high in Q_STOPPED before any access")
        await FallingEdge(dut.clk_core_o)
        dut.core_hold_i.value = 1
        await Timer(20 * self.tb_cfg.core_ps, "ps")
        read = cocotb.start_soon(regs.read(rm.ID))
        rose = None
        for cycle in range(HELD_BUS_CYCLES):
            await RisingEdge(dut.clk_bus_o)
            if rose is None and self.qch.qactive():
                rose = cycle
        self.check(rose is not None and rose <= WAKE_BUS_CYCLES,
                   f"wake: QACTIVE rose {rose} bus cycles after the read, core clock stopped")
        self.check(not int(dut.s_axil_arvalid_i.value), "wake: the read was not taken on the bus")
        self.check(not read.done(), "wake: read answered with the core clock stopped")
        write = cocotb.start_soon(self.bus_write(rm.band_reg(0, rm.BAND_CTRL),
                                                 rm.band_ctrl(True, 0)))
        await ClockCycles(dut.clk_bus_o, HELD_BUS_CYCLES)
        self.check(not write.done(), "wake: write answered with the core clock stopped")
        dut.core_hold_i.value = 0
        value = await read
        self.check(value == rm.ID_VALUE, f"wake: ID read {value:#x} once the clock runs")
        resp = await write
        self.check(resp == SLVERR, f"wake: BAND_CTRL enable answered {resp} in Q_STOPPED")
        self.check(self.qch.pins() == (0, 0), f"wake: pins {self.qch.pins()}, not Q_STOPPED")
        st = await self.expect_read(pr.PWR_STATUS, OKAY, "PWR_STATUS")
        self.check(pr.state(st) == pr.PWR_STOPPED, f"wake: PWR_STATUS {st:#x}")
        self.check(self.qch.qactive(), "wake: QACTIVE fell while Q_STOPPED")
        await self.qch.withdraw()
        await self.core_cycles(32)
        self.check(not self.qch.qactive(), "wake: QACTIVE high after Q_EXIT, nothing running")
        await self.expect_write(rm.band_reg(0, rm.BAND_CTRL), rm.band_ctrl(True, 0), OKAY,
                                "BAND_CTRL enable after Q_EXIT")
        await self.expect_write(rm.band_reg(0, rm.BAND_CTRL), rm.band_ctrl(False, 0), OKAY,
                                "BAND_CTRL disable")
        self.report(f"wake: QACTIVE {rose} bus cycles after the read with the core clock "
                    "stopped; read answered once it ran, the write refused in Q_STOPPED")

    async def bus_write(self, addr: int, value: int) -> int:
        resp = await self.env.regs.master.write(addr, value.to_bytes(4, "little"))
        return int(resp.resp)
