"""Register accesses of the results-DMA tests: the register-port agent on the harness's
core-clock register port (one access at a time, shared with the harness's RING_WR poller), with
response checking, the ring-register helpers and the poller's enables. The agent's monitor
publishes every access; the scoreboard takes the RING_WR reads from there."""

from __future__ import annotations

from cocotb.triggers import Lock

from agents.reg_port.reg_port_agent import RegPortAgent
from env.regs import regmap as rm
from env.dma.dma_reg_access_error import RegAccessError


class DmaRegPort(RegPortAgent):
    """ConfigDB: "dut". Every access checks its response: OKAY unless the caller expects an
    error."""

    def build_phase(self):
        super().build_phase()
        self.dut = self.cdb_get("dut")
        # Held around every access; a test may hold it to keep the port quiet (a reset).
        self.lock = Lock()
        self.accesses = 0
        self.poll_mask = 0

    def start_of_simulation_phase(self):
        self.dut.poll_en_i.value = 0

    async def access(self, addr: int, write: bool, wdata: int = 0,
                     wstrb: int = 0xF) -> tuple[int, bool]:
        async with self.lock:
            item = await self.run_access(addr, write, wdata, wstrb)
            self.accesses += 1
        return item.rdata, item.error

    async def read(self, addr: int, expect_error: bool = False) -> int:
        rdata, error = await self.access(addr, False)
        if error != expect_error:
            raise RegAccessError(f"read {addr:#07x}: error = {error}, expected {expect_error}")
        return rdata

    async def write(self, addr: int, value: int, expect_error: bool = False,
                    wstrb: int = 0xF) -> None:
        _, error = await self.access(addr, True, value, wstrb)
        if error != expect_error:
            raise RegAccessError(f"write {addr:#07x} = {value:#010x}: error = {error}, expected "
                                 f"{expect_error}")

    async def ring_read(self, ring: int, offset: int) -> int:
        return await self.read(rm.reg(ring, offset))

    async def ring_write(self, ring: int, offset: int, value: int) -> None:
        await self.write(rm.reg(ring, offset), value)

    def set_poll(self, ring: int, on: bool) -> None:
        """Let the harness poll RING_WR of the ring between the test's accesses, or not. The
        mask is kept here: a write to an input is read back only after the time step."""
        mask = self.poll_mask | (1 << ring) if on else self.poll_mask & ~(1 << ring)
        self.poll_mask = mask
        self.dut.poll_en_i.value = mask

    def polling(self, ring: int) -> bool:
        return bool((self.poll_mask >> ring) & 1)
