"""Sequence of the memory agent that plans error responses: chosen bursts (PlannedError) or
address windows (ErrorWindow), in the order given."""

from __future__ import annotations

from pyuvm import uvm_sequence

from agents.axi_mem.axi_mem_ctrl_item import AxiMemCtrlItem


class AxiMemErrorSeq(uvm_sequence):
    def __init__(self, name="axi_mem_error_seq", errors=()):
        super().__init__(name)
        self.errors = list(errors)

    async def body(self):
        item = AxiMemCtrlItem("errors", op="errors", value=self.errors)
        await self.start_item(item)
        await self.finish_item(item)
