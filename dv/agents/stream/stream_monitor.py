"""Passive monitor of a valid/ready stream."""

from cocotb.triggers import ReadOnly, RisingEdge
from cocotb.utils import get_sim_time
from pyuvm import UVMConfigItemNotFound, uvm_analysis_port, uvm_component

from agents.stream.stream_item import StreamItem


class StreamMonitor(uvm_component):
    """Publishes every transferred word on ap, stamped with its cycle number and time.

    The handshake is sampled in the read-only phase after each rising edge and the transfer is
    committed at the next edge, unless a reset tracked by tracker asserted in between (the edge
    then found the design in reset and took nothing). While the port's own reset is low the
    port is ignored. With check_hold the monitor also checks the valid/ready rule on the port:
    once valid is high, valid and data hold until the handshake. allow_drop() exempts the
    current cycle from that check (a flush that the test applied at the last edge).

    Configuration: if_key (attribute, set by the parent) names the ConfigDB entry of the
    StreamIf; the ConfigDB entry "tracker" is an optional ResetTracker. With the optional entry
    "reset_window" (a CrossingResetWindow, the two sides of a crossing) a transfer is voided
    only by an assertion of the port's own reset, and valid may fall without a handshake only
    at the destination edges the window allows after a reset of the other side.
    """

    def __init__(self, name, parent):
        super().__init__(name, parent)
        self.ap = uvm_analysis_port("ap", self)
        self.if_key = "src_if"
        self.iface = None
        self.tracker = None
        self.window = None
        self.check_hold = False
        self.cycle = 0
        self.count = 0
        self.errors = []
        self._drop_allowed = False

    def allow_drop(self):
        self._drop_allowed = True

    def build_phase(self):
        self.iface = self.cdb_get(self.if_key)
        try:
            self.tracker = self.cdb_get("tracker")
        except UVMConfigItemNotFound:  # no reset under traffic in this test
            self.tracker = None
        try:
            self.window = self.cdb_get("reset_window")
        except UVMConfigItemNotFound:  # no one-sided reset of a crossing in this test
            self.window = None

    def _error(self, msg):
        self.errors.append(msg)
        self.logger.error(msg)

    async def run_phase(self):
        port = self.iface
        pending = None
        observed_ps = 0
        stalled = None  # (data) of a word that was valid without ready in the last cycle
        while True:
            await RisingEdge(port.clk)
            self.cycle += 1
            edge_ps = get_sim_time("ps")
            own = port.rst_n if self.window is not None else None
            voided = self.tracker is not None and self.tracker.voids(observed_ps, edge_ps, own)
            if pending is not None and not voided:
                item = StreamItem("observed", pending)
                item.cycle = self.cycle
                item.time_ps = edge_ps
                self.count += 1
                self.ap.write(item)
            if voided:
                stalled = None
            pending = None
            await ReadOnly()
            observed_ps = get_sim_time("ps")
            if not int(port.rst_n.value):
                stalled = None
                continue
            if self.window is not None:
                if self.window.drop_allowed():
                    stalled = None
            elif self.tracker is not None and self.tracker.any_low():
                stalled = None
            if self._drop_allowed:
                self._drop_allowed = False
                stalled = None
            valid = bool(int(port.valid.value))
            ready = port.ready is None or bool(int(port.ready.value))
            data = int(port.data.value) if valid else None
            if self.check_hold and stalled is not None:
                if not valid:
                    self._error(f"{port.name}: valid dropped before the handshake (cycle {self.cycle})")
                elif data != stalled:
                    self._error(f"{port.name}: data changed from 0x{stalled:x} to 0x{data:x} while "
                                f"valid without ready (cycle {self.cycle})")
            if valid and ready:
                pending = data
            stalled = data if valid and not ready else None

    def check_phase(self):
        assert not self.errors, f"{self.get_full_name()}: {len(self.errors)} protocol errors, " \
            f"first: {self.errors[0]}"
