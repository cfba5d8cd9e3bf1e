"""Sequence of the RF-port agent: plays one block of codes."""

import pyuvm

from env.rf.rf_port_item import RfSamples


class RfBlockSeq(pyuvm.uvm_sequence):
    """Plays i_codes/q_codes (with an optional valid mask) as one item."""

    def __init__(self, name, i_codes, q_codes, valid=None, wait_done=True):
        super().__init__(name)
        self.item = RfSamples(f"{name}_item", i_codes, q_codes, valid, wait_done)

    async def body(self):
        await self.start_item(self.item)
        await self.finish_item(self.item)
