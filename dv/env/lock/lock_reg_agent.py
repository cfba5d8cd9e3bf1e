"""Register agent of the lock unit's window: one access at a time on reg_req_valid_i /
reg_req_i (a one-cycle pulse, as the register file forwards it: the full address, the strobe
0xF for a write and 0 for a read unless given), the answer counted by the harness
(reg_rsp_count_o, reg_rsp_last_o) within RSP_TIMEOUT_CYCLES; checked() compares the answer
with the register model."""

from __future__ import annotations

import pyuvm
from cocotb.triggers import FallingEdge, Lock

from env.lock.lock_structs import REG_REQ, REG_RSP

RSP_TIMEOUT_CYCLES = 64
WINDOW = 0x0B000


class LockRegAgent(pyuvm.uvm_component):
    """ConfigDB: "dut"; attribute model: the register model (access(off, write, wdata,
    wstrb) -> (rdata, error)), set by the test. Every access is kept in log as (offset,
    write, data, error, cycle of the request)."""

    def build_phase(self):
        self.dut = pyuvm.ConfigDB().get(self, "", "dut")
        self.model = None
        self.lock = Lock()
        self.log: list[tuple] = []
        self.req_cycle = None
        self.rsp_cycles = []      # cycles from request to answer

    def start_of_simulation_phase(self):
        self.dut.reg_req_valid_i.value = 0
        self.dut.reg_req_i.value = 0

    async def access(self, off: int, write: bool, wdata: int = 0, wstrb: int | None = None):
        """(rdata, error) of one access at window offset off."""
        if wstrb is None:
            wstrb = 0xF if write else 0
        async with self.lock:
            dut = self.dut
            await FallingEdge(dut.clk)
            count = int(dut.reg_rsp_count_o.value)
            dut.reg_req_i.value = REG_REQ.pack({"addr": (WINDOW + off) & 0xFFFFF,
                                                "write": int(write),
                                                "wdata": wdata & 0xFFFF_FFFF, "wstrb": wstrb})
            dut.reg_req_valid_i.value = 1
            self.req_cycle = int(dut.cycle_o.value)
            await FallingEdge(dut.clk)
            dut.reg_req_valid_i.value = 0
            for _ in range(RSP_TIMEOUT_CYCLES):
                if int(dut.reg_rsp_count_o.value) != count:
                    break
                await FallingEdge(dut.clk)
            else:
                raise AssertionError(f"no register answer within {RSP_TIMEOUT_CYCLES} cycles "
                                     f"(offset {off:#x})")
            self.rsp_cycles.append(int(dut.cycle_o.value) - self.req_cycle)
            await FallingEdge(dut.clk)
            assert int(dut.reg_rsp_count_o.value) == count + 1, \
                f"offset {off:#x}: {int(dut.reg_rsp_count_o.value) - count} answers to one access"
            rsp = REG_RSP.unpack(int(dut.reg_rsp_last_o.value))
        result = (rsp["rdata"], bool(rsp["error"]))
        self.log.append((off, write, wdata if write else result[0], result[1], self.req_cycle))
        return result

    async def checked(self, off: int, write: bool, wdata: int = 0, wstrb: int | None = None):
        """An access whose answer must equal the register model's (the model acts too)."""
        if wstrb is None:
            wstrb = 0xF if write else 0
        got = await self.access(off, write, wdata, wstrb)
        want = self.model.access(off, write, wdata, wstrb)
        what = f"{'write' if write else 'read'} {off:#05x}"
        if write:
            assert got[1] == want[1], f"{what}: error {got[1]}, specification {want[1]}"
        else:
            assert got == (want[0], want[1]), \
                f"{what}: ({got[0]:#x}, {got[1]}), specification ({want[0]:#x}, {want[1]})"
        return got

    async def write(self, off: int, value: int) -> None:
        await self.checked(off, True, value)

    async def read(self, off: int) -> int:
        return (await self.checked(off, False))[0]
