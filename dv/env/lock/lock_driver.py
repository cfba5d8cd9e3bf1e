"""Epoch driver of the lock unit's harness: takes LockEpochItems from its sequencer and appends
each to the harness queue of the channel's lane (push_valid_i for one cycle, lane c mod
num_lanes), waiting while the queue has no room; the harness offers the queued epochs on the
unit's epoch inputs with valid/ready while release_i is high."""

from __future__ import annotations

import pyuvm
from cocotb.triggers import FallingEdge, Timer


class LockDriver(pyuvm.uvm_driver):
    """ConfigDB: "dut", "types" (LockTypes), "period_ps"."""

    def build_phase(self):
        self.dut = pyuvm.ConfigDB().get(self, "", "dut")
        self.types = pyuvm.ConfigDB().get(self, "", "types")
        self.period_ps = pyuvm.ConfigDB().get(self, "", "period_ps")
        self.nl = self.types.cfg["num_lanes"]
        self.pushed = 0

    def start_of_simulation_phase(self):
        for name in ("push_valid_i", "push_lane_i", "push_data_i", "release_i"):
            getattr(self.dut, name).value = 0

    async def run_phase(self):
        while True:
            item = await self.seq_item_port.get_next_item()
            await self.push(item.epoch)
            self.seq_item_port.item_done()

    async def push(self, epoch: dict) -> None:
        dut = self.dut
        while int(dut.queue_free_o.value) < 2:
            await Timer(50 * self.period_ps, "ps")
        await FallingEdge(dut.clk)
        dut.push_data_i.value = self.types.epoch_word(epoch)
        dut.push_lane_i.value = epoch["chan"] % self.nl
        dut.push_valid_i.value = 1
        await FallingEdge(dut.clk)
        dut.push_valid_i.value = 0
        self.pushed += 1

    def release(self, on: bool = True) -> None:
        self.dut.release_i.value = int(on)
