"""Driver of the AXI4-Lite register bus: items from its sequencer in order; whole-word and byte
accesses go to cocotbext-axi's AxiLiteMaster as they come (several in flight, as concurrent
callers issue them), raw accesses (any address, any strobe) as single beats on the master's AW,
W and AR channels, answered from its B and R channels, once every access in flight has been
answered, so that no answer can reach the wrong access. Each item's `answered` event is set
with its answer."""

from __future__ import annotations

import logging

import cocotb
import pyuvm
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

from env.common.signal_view import PortView


class AxilDriver(pyuvm.uvm_driver):
    """ConfigDB: "dut" (harness with s_axil_* ports, clk_bus_o, rst_bus_ni)."""

    def build_phase(self):
        self.dut = pyuvm.ConfigDB().get(self, "", "dut")
        self.master = None
        self.in_flight: set = set()

    def connect_phase(self):
        bus = AxiLiteBus.from_prefix(PortView(self.dut), "s_axil")
        self.master = AxiLiteMaster(bus, self.dut.clk_bus_o, self.dut.rst_bus_ni,
                                    reset_active_level=False)
        wif, rif = self.master.write_if, self.master.read_if
        for obj in (wif.aw_channel, wif.w_channel, wif.b_channel, rif.ar_channel,
                    rif.r_channel, wif, rif):
            obj.log.setLevel(logging.WARNING)

    async def run_phase(self):
        while True:
            item = await self.seq_item_port.get_next_item()
            if item.kind == "raw":
                for task in list(self.in_flight):
                    await task
                await self._answer(item)
            else:
                task = cocotb.start_soon(self._answer(item))
                self.in_flight.add(task)
            self.seq_item_port.item_done()

    async def _answer(self, item) -> None:
        try:
            await self.execute(item)
        finally:
            item.answered.set()
            self.in_flight = {t for t in self.in_flight if not t.done()}

    async def execute(self, item) -> None:
        if item.kind == "raw":
            await (self._raw_write(item) if item.write else self._raw_read(item))
        elif item.write:
            data = item.data_bytes if item.kind == "bytes" else item.data.to_bytes(4, "little")
            resp = await self.master.write(item.addr, data)
            item.resp = None if resp is None else int(resp.resp)
        else:
            resp = await self.master.read(item.addr, 4)
            if resp is None:
                item.resp = None
            else:
                item.resp = int(resp.resp)
                item.rdata = int.from_bytes(resp.data, "little")

    async def _raw_write(self, item) -> None:
        wif = self.master.write_if
        aw = wif.aw_channel._transaction_obj()
        aw.awaddr = item.addr
        aw.awprot = 0
        w = wif.w_channel._transaction_obj()
        w.wdata = item.data
        w.wstrb = item.strb
        await wif.aw_channel.send(aw)
        await wif.w_channel.send(w)
        b = await wif.b_channel.recv()
        item.resp = int(b.bresp)

    async def _raw_read(self, item) -> None:
        rif = self.master.read_if
        ar = rif.ar_channel._transaction_obj()
        ar.araddr = item.addr
        ar.arprot = 0
        await rif.ar_channel.send(ar)
        r = await rif.r_channel.recv()
        item.resp = int(r.rresp)
        item.rdata = int(r.rdata)
