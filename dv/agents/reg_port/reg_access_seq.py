"""Sequence of one register access on a register-port agent; after it ran, `item` holds the
answer (read data and error)."""

from __future__ import annotations

from pyuvm import uvm_sequence

from agents.reg_port.reg_port_item import RegPortItem


class RegAccessSeq(uvm_sequence):
    def __init__(self, name="reg_access_seq", addr=0, write=False, wdata=0, wstrb=0xF):
        super().__init__(name)
        self.item = RegPortItem("access", addr, write, wdata, wstrb)

    async def body(self):
        await self.start_item(self.item)
        await self.finish_item(self.item)
