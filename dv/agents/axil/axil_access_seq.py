"""Sequence of one AXI4-Lite access on the agent's sequencer; after it ran, `item` holds the
answer (the driver takes the next item while an access is in flight, so the sequence waits for
the answer itself)."""

from __future__ import annotations

from pyuvm import uvm_sequence

from agents.axil.axil_item import AxilItem


class AxilAccessSeq(uvm_sequence):
    def __init__(self, name="axil_access_seq", **fields):
        super().__init__(name)
        self.item = AxilItem("access", **fields)

    async def body(self):
        await self.start_item(self.item)
        await self.finish_item(self.item)
        await self.item.answered.wait()
