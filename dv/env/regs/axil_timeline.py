"""Bus-clock timeline of the accesses on the AXI4-Lite register port of acg_top, which takes one
access at a time (integration guide, "AXI4-Lite subordinate"): for each access the bus edge of
its address handshake (AR, or AW with W) and the bus edge at which the VALID of its answer (R
or B) is first seen, with the answer. Sampled at every rising bus edge at the harness pins (the
design's outputs reach them 100 ps late, so an edge sees what the design presented at it); a
bus reset drops the access in flight."""

from __future__ import annotations

import cocotb
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time


class AxilTimeline:
    def __init__(self, dut):
        self.dut = dut
        self.edge = 0              # bus edges since start()
        self.edge_ps = -1          # time of the last one
        self.open = None           # the access in flight: dict
        self.done: list[dict] = []

    def start(self) -> "AxilTimeline":
        cocotb.start_soon(self._run())
        return self

    async def _run(self) -> None:
        dut = self.dut
        prev_r = 0
        prev_b = 0
        while True:
            await RisingEdge(dut.clk_bus_o)
            self.edge += 1
            self.edge_ps = int(get_sim_time("ps"))
            if not int(dut.rst_bus_ni.value):
                self.open = None
                prev_r = prev_b = 0
                continue
            ar = int(dut.s_axil_arvalid_i.value) and int(dut.s_axil_arready_o.value)
            aw = int(dut.s_axil_awvalid_i.value) and int(dut.s_axil_awready_o.value)
            r = int(dut.s_axil_rvalid_o.value)
            b = int(dut.s_axil_bvalid_o.value)
            if ar or aw:
                addr = dut.s_axil_araddr_i if ar else dut.s_axil_awaddr_i
                self.open = {"write": bool(aw), "addr": int(addr.value), "hs_edge": self.edge,
                             "hs_ps": self.edge_ps}
            if self.open is not None and ((r and not prev_r) or (b and not prev_b)):
                acc = self.open
                acc["rsp_edge"] = self.edge
                acc["rsp_ps"] = self.edge_ps
                acc["resp"] = int((dut.s_axil_bresp_o if b else dut.s_axil_rresp_o).value)
                acc["rdata"] = 0 if b else int(dut.s_axil_rdata_o.value)
                self.done.append(acc)
                self.open = None
            prev_r, prev_b = r, b
