"""Sequence of host channel commands, run one after the other."""

from pyuvm import uvm_sequence


class SchedCmdSeq(uvm_sequence):
    """Sends the given SchedCmdItem objects in order; each is answered before the next."""

    def __init__(self, name="cmd_seq", items=()):
        super().__init__(name)
        self.items = list(items)

    async def body(self):
        for item in self.items:
            await self.start_item(item)
            await self.finish_item(item)
