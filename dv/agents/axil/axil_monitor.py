"""Passive monitor of the AXI4-Lite register bus at the harness pins: every AW, W, B, AR and R
handshake sampled at the bus clock's rising edge, writes assembled in order (AW with W, then
B) and reads (AR, then R), each completed access published as an AxilItem on `ap`. It wakes on
the valid signals and samples clock edges only while a beat is offered. A bus reset drops the
accesses in flight (they are never answered)."""

from __future__ import annotations

import collections

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge, RisingEdge

from agents.axil.axil_item import AxilItem
from env.common.signal_view import PortView


class AxilMonitor(pyuvm.uvm_monitor):
    """ConfigDB: "dut"."""

    def build_phase(self):
        self.ap = pyuvm.uvm_analysis_port("ap", self)
        self.dut = pyuvm.ConfigDB().get(self, "", "dut")
        self.view = PortView(self.dut)
        self.aw = collections.deque()
        self.w = collections.deque()
        self.ar = collections.deque()
        self.count = 0
        self.errors: list[str] = []

    async def run_phase(self):
        v = self.view
        channels = (
            (v.s_axil_awvalid, v.s_axil_awready, self._aw),
            (v.s_axil_wvalid, v.s_axil_wready, self._w),
            (v.s_axil_bvalid, v.s_axil_bready, self._b),
            (v.s_axil_arvalid, v.s_axil_arready, self._ar),
            (v.s_axil_rvalid, v.s_axil_rready, self._r),
        )
        for valid, ready, take in channels:
            cocotb.start_soon(self._channel(valid, ready, take))
        cocotb.start_soon(self._reset())

    def _bit(self, handle) -> int:
        value = handle.value
        return int(value) if value.is_resolvable else 0

    async def _channel(self, valid, ready, take) -> None:
        clk = self.dut.clk_bus_o
        while True:
            if not self._bit(valid):
                await RisingEdge(valid)
            await RisingEdge(clk)
            if self._bit(self.dut.rst_bus_ni) and self._bit(valid) and self._bit(ready):
                take()

    async def _reset(self) -> None:
        while True:
            await FallingEdge(self.dut.rst_bus_ni)
            self.aw.clear()
            self.w.clear()
            self.ar.clear()

    def _aw(self) -> None:
        self.aw.append(int(self.view.s_axil_awaddr.value))

    def _w(self) -> None:
        self.w.append((int(self.view.s_axil_wdata.value), int(self.view.s_axil_wstrb.value)))

    def _b(self) -> None:
        if not self.aw or not self.w:
            self.errors.append("B response without an AW and a W beat")
            return
        data, strb = self.w.popleft()
        item = AxilItem("observed", self.aw.popleft(), True, data, strb, "raw")
        item.resp = int(self.view.s_axil_bresp.value)
        self._publish(item)

    def _ar(self) -> None:
        self.ar.append(int(self.view.s_axil_araddr.value))

    def _r(self) -> None:
        if not self.ar:
            self.errors.append("R beat without an AR")
            return
        item = AxilItem("observed", self.ar.popleft(), False, kind="raw")
        item.resp = int(self.view.s_axil_rresp.value)
        item.rdata = int(self.view.s_axil_rdata.value)
        self._publish(item)

    def _publish(self, item) -> None:
        self.count += 1
        self.ap.write(item)

    def check_phase(self):
        assert not self.errors, f"{self.get_full_name()}: {self.errors[0]}"
