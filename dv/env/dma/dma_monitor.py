"""Passive monitor of the results-DMA harness's core-clock side: wakes on the harness's
counters (RING_WR changes seen by the poller, ring threshold and error events) and hands each
one, with its core cycle, to the scoreboard. The AXI4 port is the memory agent's monitor's. A
counter that moved by more than one between two wake-ups means an event was missed, which
fails the test."""

from __future__ import annotations

import cocotb
import pyuvm
from cocotb.triggers import Timer

from env.regs import regmap as rm
from env.dma import dma_types as dt


class DmaMonitor(pyuvm.uvm_component):
    """ConfigDB: "dut", "scoreboard" (DmaScoreboard)."""

    def build_phase(self):
        self.dut = pyuvm.ConfigDB().get(self, "", "dut")
        self.sb = pyuvm.ConfigDB().get(self, "", "scoreboard")

    async def run_phase(self):
        dut = self.dut
        # The harness's counters start from their random initial state and are cleared by an
        # initial block at time 0: watch them from just after.
        await Timer(1, "ns")
        cocotb.start_soon(self._watch(dut.evt_error_count_o, self._err_evt))
        cocotb.start_soon(self._watch_fields(dut.poll_chg_count_o, rm.NUM_RINGS,
                                             self._wr_change))
        cocotb.start_soon(self._watch_fields(dut.evt_ring_count_o, rm.NUM_RINGS,
                                             self._ring_evt))

    async def _watch(self, counter, handler):
        last = int(counter.value)
        while True:
            await counter.value_change
            now = int(counter.value)
            if now != last + 1:
                self.sb.fail(f"monitor: {counter._name} moved from {last} to {now}")
            last = now
            handler()

    async def _watch_fields(self, counters, count, handler):
        """A vector of 32-bit counters: handler(index) once per increment of field index."""
        last = [self._ring_field(counters, r) for r in range(count)]
        while True:
            await counters.value_change
            for r in range(count):
                now = self._ring_field(counters, r)
                if now != last[r]:
                    if now != last[r] + 1:
                        self.sb.fail(f"monitor: {counters._name}[{r}] moved from {last[r]} to "
                                     f"{now}")
                    last[r] = now
                    handler(r)

    @staticmethod
    def _ring_field(vector, ring: int) -> int:
        return (int(vector.value) >> (32 * ring)) & dt.MASK32

    def _err_evt(self):
        self.sb.on_error_event(int(self.dut.evt_error_cycle_o.value))

    def _wr_change(self, ring: int):
        self.sb.on_wr_poll(ring, self._ring_field(self.dut.poll_wr_o, ring),
                           self._ring_field(self.dut.poll_chg_cycle_o, ring))

    def _ring_evt(self, ring: int):
        self.sb.on_ring_event(ring, self._ring_field(self.dut.evt_ring_cycle_o, ring))
