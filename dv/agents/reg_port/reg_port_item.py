"""One register access of a harness register port: address, direction, write data and
strobes, and its answer (read data, error) with the core cycle of the answer."""

from __future__ import annotations

from pyuvm import uvm_sequence_item


class RegPortItem(uvm_sequence_item):
    def __init__(self, name="reg_access", addr=0, write=False, wdata=0, wstrb=0xF):
        super().__init__(name)
        self.addr = addr
        self.write = write
        self.wdata = wdata & 0xFFFFFFFF
        self.wstrb = wstrb
        self.rdata = 0
        self.error = False
        self.cycle = -1

    def __str__(self):
        kind = f"write {self.wdata:#010x}" if self.write else f"read {self.rdata:#010x}"
        return f"{self.addr:#07x} {kind}{' error' if self.error else ''}@{self.cycle}"
