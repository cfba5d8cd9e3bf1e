"""Pin-level observation for the memory agent's monitor: cocotbext-axi's passive channel
monitors on the five channels of a manager port, each handshake published with its bus cycle
(counted from the first clock edge seen) and time."""

from __future__ import annotations

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiBus
from cocotbext.axi.axi_channels import (AxiARMonitor, AxiAWMonitor, AxiBMonitor, AxiRMonitor,
                                        AxiWMonitor)

from env.common.signal_view import PortView

# cocotbext-axi payload names of each channel -> AxiXferItem fields.
_FIELDS = {
    "aw": {"awid": "id", "awaddr": "addr", "awlen": "len", "awsize": "size",
           "awburst": "burst", "awlock": "lock", "awcache": "cache", "awprot": "prot",
           "awqos": "qos"},
    "w": {"wstrb": "strb", "wlast": "last"},
    "b": {"bid": "id", "bresp": "resp"},
    "ar": {"arid": "id", "araddr": "addr", "arlen": "len", "arsize": "size",
           "arburst": "burst", "arlock": "lock", "arcache": "cache", "arprot": "prot",
           "arqos": "qos"},
    "r": {"rid": "id", "rresp": "resp", "rlast": "last"},
}


class AxiPinTap:
    def __init__(self, dut, prefix: str = "m_axi", clock=None, reset=None):
        self.dut = dut
        self.prefix = prefix
        self.clock = clock if clock is not None else dut.clk_bus_o
        self.reset = reset if reset is not None else dut.rst_bus_ni
        self.t0 = None
        self.period = None

    async def run(self, publish) -> None:
        bus = AxiBus.from_prefix(PortView(self.dut), self.prefix)
        monitors = {
            "aw": AxiAWMonitor(bus.write.aw, self.clock, self.reset, reset_active_level=False),
            "w": AxiWMonitor(bus.write.w, self.clock, self.reset, reset_active_level=False),
            "b": AxiBMonitor(bus.write.b, self.clock, self.reset, reset_active_level=False),
            "ar": AxiARMonitor(bus.read.ar, self.clock, self.reset, reset_active_level=False),
            "r": AxiRMonitor(bus.read.r, self.clock, self.reset, reset_active_level=False),
        }
        for mon in monitors.values():
            mon.log.setLevel("WARNING")
        await RisingEdge(self.clock)
        first = get_sim_time("ps")
        await RisingEdge(self.clock)
        self.period = get_sim_time("ps") - first
        self.t0 = first
        for kind, mon in monitors.items():
            cocotb.start_soon(self._drain(kind, mon, publish))

    async def _drain(self, kind, mon, publish):
        names = _FIELDS[kind]
        while True:
            obj = await mon.recv()
            now = get_sim_time("ps")
            fields = {item: int(getattr(obj, sig)) for sig, item in names.items()
                      if hasattr(obj, sig)}
            publish(kind, int((now - self.t0) // self.period), now, fields)
