"""Sequence of the memory agent that sets the withholding of channels: one pause generator (or
None) per channel named."""

from __future__ import annotations

from pyuvm import uvm_sequence

from agents.axi_mem.axi_mem_ctrl_item import AxiMemCtrlItem


class AxiMemPauseSeq(uvm_sequence):
    def __init__(self, name="axi_mem_pause_seq", pauses=None):
        super().__init__(name)
        self.pauses = dict(pauses or {})

    async def body(self):
        for channel, generator in self.pauses.items():
            item = AxiMemCtrlItem("pause", op="pause", value=generator, channel=channel)
            await self.start_item(item)
            await self.finish_item(item)
