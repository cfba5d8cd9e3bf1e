"""AXI4-Lite register-bus agent: sequencer, driver and passive monitor (`ap`), and the register
access methods the tests call, each one AxilAccessSeq on the sequencer: whole-word read and
write with the response checked (OKAY unless SLVERR is expected), byte writes (a partial
strobe), 48-bit LO/HI pairs, polling; and accesses whose answer is returned instead of checked
(bus_read, bus_write, raw_read, raw_write: any address and strobe, None when a bus reset flushed
them)."""

from __future__ import annotations

import pyuvm
from cocotb.triggers import ClockCycles, Timer
from cocotbext.axi import AxiResp

from agents.axil.axil_access_seq import AxilAccessSeq
from agents.axil.axil_driver import AxilDriver
from agents.axil.axil_monitor import AxilMonitor
from env.regs.reg_access_error import RegAccessError


class AxilAgent(pyuvm.uvm_agent):
    """ConfigDB: "dut" (harness with s_axil_* ports, clk_bus_o, rst_bus_ni)."""

    def build_phase(self):
        super().build_phase()
        self.dut = pyuvm.ConfigDB().get(self, "", "dut")
        self.seqr = pyuvm.uvm_sequencer("seqr", self)
        self.driver = AxilDriver("driver", self)
        self.monitor = AxilMonitor("monitor", self)
        self.accesses = 0

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.seqr.seq_item_export)
        self.ap = self.monitor.ap

    @property
    def master(self):
        """The driver's AxiLiteMaster (pause generators on its channels; the monitor sees every
        access made through it)."""
        return self.driver.master

    async def access(self, **fields):
        seq = AxilAccessSeq("access", **fields)
        await seq.start(self.seqr)
        self.accesses += 1
        return seq.item

    # ---- Answers returned --------------------------------------------------------------------
    async def bus_write(self, addr: int, value: int):
        """Whole-word write; BRESP, or None when a bus reset flushed it."""
        return (await self.access(addr=addr, write=True, data=value)).resp

    async def bus_read(self, addr: int):
        """Whole-word read; (RRESP, data), or None when a bus reset flushed it."""
        item = await self.access(addr=addr)
        return None if item.resp is None else (item.resp, item.rdata)

    async def raw_write(self, addr: int, data: int, strb: int) -> int:
        """One AW + W beat with this address and strobe; BRESP."""
        return (await self.access(addr=addr, write=True, data=data, strb=strb, kind="raw")).resp

    async def raw_read(self, addr: int) -> tuple[int, int]:
        """One AR beat with this address; (RRESP, RDATA)."""
        item = await self.access(addr=addr, kind="raw")
        return item.resp, item.rdata

    # ---- Checked accesses --------------------------------------------------------------------
    @staticmethod
    def _check(kind: str, addr: int, resp, expect_error: bool) -> None:
        want = AxiResp.SLVERR if expect_error else AxiResp.OKAY
        if resp != want:
            got = "flushed" if resp is None else AxiResp(resp).name
            raise RegAccessError(f"{kind} {addr:#07x}: response {got}, expected {want.name}")

    async def write(self, addr: int, value: int, expect_error: bool = False) -> None:
        """Whole-word write (WSTRB = 0xF)."""
        self._check("write", addr, await self.bus_write(addr, value), expect_error)

    async def write_bytes(self, addr: int, data: bytes, expect_error: bool = True) -> None:
        """A write of fewer than four bytes (a partial strobe), refused by the register map."""
        item = await self.access(addr=addr, write=True, kind="bytes", data_bytes=data)
        self._check("partial write", addr, item.resp, expect_error)

    async def read(self, addr: int, expect_error: bool = False) -> int:
        item = await self.access(addr=addr)
        self._check("read", addr, item.resp, expect_error)
        return item.rdata

    async def read48(self, lo_addr: int) -> int:
        """A 48-bit LO/HI pair: LO first (it captures HI), then HI."""
        lo = await self.read(lo_addr)
        hi = await self.read(lo_addr + 4)
        return lo | ((hi & 0xFFFF) << 32)

    async def poll(self, addr: int, mask: int, value: int, timeout_ns: float,
                   interval_ns: float = 200.0) -> int:
        """Read addr until (data & mask) == value; fails after timeout_ns of simulated time."""
        waited = 0.0
        while True:
            data = await self.read(addr)
            if (data & mask) == value:
                return data
            if waited >= timeout_ns:
                raise RegAccessError(f"poll {addr:#07x}: {data:#010x} & {mask:#x} never became "
                                     f"{value:#x} within {timeout_ns} ns")
            await Timer(interval_ns, "ns")
            waited += interval_ns

    async def idle(self, cycles: int) -> None:
        await ClockCycles(self.dut.clk_bus_o, cycles)
