"""Sequence of the memory agent that switches the subordinate to another configuration (its
orderings, latencies, withholding and error rates) from the next burst on."""

from __future__ import annotations

from pyuvm import uvm_sequence

from agents.axi_mem.axi_mem_ctrl_item import AxiMemCtrlItem


class AxiMemCfgSeq(uvm_sequence):
    def __init__(self, name="axi_mem_cfg_seq", cfg=None):
        super().__init__(name)
        self.cfg = cfg

    async def body(self):
        item = AxiMemCtrlItem("cfg", op="cfg", value=self.cfg)
        await self.start_item(item)
        await self.finish_item(item)
