"""Monitor of the front end's band events: counts the one-cycle refused and overflow-stop
events of every band and records the running level changes, woken only when band_evt_o
changes.

Nothing is counted before the first complete reset of the core domain (the random initial
state may show an event bit set), so the monitor waits for the reset input to fall and rise
once and takes the value it then sees as the starting point."""

from __future__ import annotations

import pyuvm
from cocotb.triggers import FallingEdge, RisingEdge
from cocotb.utils import get_sim_time

from env.fe import fe_types as ft
from env.fe.band_evt import BandEvt


class BandEvtMonitor(pyuvm.uvm_monitor):
    """ConfigDB: "dut" (harness with band_evt_o and rst_core_ni), "num_bands".

    refused[b], overflow_stops[b]: events counted; events: (band, kind, time_ps) of each
    ("refused" or "overflow_stop"); running_changes: (band, running, time_ps)."""

    def build_phase(self):
        self.dut = pyuvm.ConfigDB().get(self, "", "dut")
        self.num_bands = pyuvm.ConfigDB().get(self, "", "num_bands")
        self.refused = [0] * self.num_bands
        self.overflow_stops = [0] * self.num_bands
        self.events: list[tuple[int, str, int]] = []
        self.running_changes: list[tuple[int, bool, int]] = []

    def decode(self, b: int) -> BandEvt:
        value = int(self.dut.band_evt_o.value)
        return BandEvt.decode((value >> (ft.BAND_EVT_BITS * b)) & 0b111)

    async def run_phase(self):
        await FallingEdge(self.dut.rst_core_ni)
        await RisingEdge(self.dut.rst_core_ni)
        last = [self.decode(b) for b in range(self.num_bands)]
        while True:
            await self.dut.band_evt_o.value_change
            now = get_sim_time("ps")
            for b in range(self.num_bands):
                evt = self.decode(b)
                if evt.cfg_refused and not last[b].cfg_refused:
                    self.refused[b] += 1
                    self.events.append((b, "refused", now))
                if evt.overflow_stop and not last[b].overflow_stop:
                    self.overflow_stops[b] += 1
                    self.events.append((b, "overflow_stop", now))
                if evt.running != last[b].running:
                    self.running_changes.append((b, evt.running, now))
                last[b] = evt
