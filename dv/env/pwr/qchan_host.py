"""The SoC power controller's side of the Q-Channel as the power tests drive it: QREQn driven
between core clock edges, the device's answer waited for (every change of the answer pins must
be the answer: (QACCEPTn, QDENY) stays (1, 0) until then; the answer's time is counted in core
cycles from the request), and PWR_STATUS decoded (power control unit page, "Quiesce
sequence"; registers page, "Power control (0x07000)"). The bound acg_qchannel_checker checks
the handshake rules on both sides."""

from __future__ import annotations

from cocotb.triggers import Edge, FallingEdge, First, Timer
from cocotb.utils import get_sim_time

from env.pwr import pwr_regmap as pr

ACCEPTED = (0, 0)
DENIED = (1, 1)
RUN = (1, 0)


class QChanHost:
    """dut: the harness (qreq_ni, qaccept_no, qdeny_o, qactive_o, clk_core_o); regs: the
    register agent; core_ps: the core clock period."""

    def __init__(self, dut, regs, core_ps: int):
        self.dut = dut
        self.regs = regs
        self.core_ps = core_ps
        self.lowered_ps = None   # simulation time of the last request (QREQn falling)

    def pins(self) -> tuple[int, int]:
        return int(self.dut.qaccept_no.value), int(self.dut.qdeny_o.value)

    def qactive(self) -> bool:
        return bool(int(self.dut.qactive_o.value))

    async def _answer(self, wanted: tuple, max_cycles: int, what: str) -> tuple[tuple, int]:
        """Waits for a change of the answer pins (at most max_cycles core cycles); every change
        must reach one of the wanted states. Returns them and the core cycles taken."""
        dut = self.dut
        start = self.pins()
        t0 = get_sim_time("ps")
        period = self.core_ps
        deadline = t0 + max_cycles * period
        while True:
            left = deadline - get_sim_time("ps")
            if left <= 0:
                raise AssertionError(f"{what}: no answer within {max_cycles} core cycles, pins "
                                     f"{self.pins()}")
            timer = Timer(left, "ps")
            fired = await First(Edge(dut.qaccept_no), Edge(dut.qdeny_o), timer)
            await FallingEdge(dut.clk_core_o)
            now = self.pins()
            if now in wanted:
                cycles = max(1, round((get_sim_time("ps") - t0) / period))
                return now, cycles
            assert now == start, f"{what}: pins (QACCEPTn, QDENY) went {start} -> {now}"
            if fired is timer:
                raise AssertionError(f"{what}: no answer within {max_cycles} core cycles, pins "
                                     f"{self.pins()}")

    async def request(self, max_cycles: int) -> tuple[str, int]:
        """Lower QREQn from Q_RUN; returns ("accepted" or "denied", core cycles to the answer)."""
        await FallingEdge(self.dut.clk_core_o)
        assert self.pins() == RUN, f"request from pins {self.pins()}, not Q_RUN"
        self.dut.qreq_ni.value = 0
        self.lowered_ps = get_sim_time("ps")
        pins, cycles = await self._answer((ACCEPTED, DENIED), max_cycles, "request")
        return ("accepted" if pins == ACCEPTED else "denied"), cycles

    async def withdraw(self, max_cycles: int = 8) -> int:
        """Raise QREQn; returns the core cycles to Q_RUN."""
        await FallingEdge(self.dut.clk_core_o)
        self.dut.qreq_ni.value = 1
        _, cycles = await self._answer((RUN,), max_cycles, "withdrawal")
        return cycles

    async def status(self) -> int:
        return await self.regs.read(pr.PWR_STATUS)

    async def check_status(self, state: int, reason: int, sticky: int, what: str) -> int:
        """PWR_STATUS state, deny reason and the sticky accept/deny bits; clears the sticky
        bits it checked."""
        st = await self.status()
        assert pr.state(st) == state, f"{what}: PWR_STATUS {st:#x}, state {pr.state(st)} " \
            f"expected {state}"
        assert pr.deny_reason(st) == reason, f"{what}: PWR_STATUS {st:#x}, deny reason " \
            f"{pr.deny_reason(st)} expected {reason}"
        got = st & (pr.ST_ACCEPTED | pr.ST_DENIED)
        assert got == sticky, f"{what}: PWR_STATUS {st:#x}, sticky bits {got:#x} expected " \
            f"{sticky:#x}"
        draining = bool(st & pr.ST_DRAINING)
        assert draining == (pr.PWR_DRAIN <= state <= pr.PWR_STOP), \
            f"{what}: PWR_STATUS {st:#x}, draining bit against state {state}"
        if sticky:
            await self.regs.write(pr.PWR_STATUS, sticky)
        return st
