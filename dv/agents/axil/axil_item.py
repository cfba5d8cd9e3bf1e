"""One AXI4-Lite access: address, direction, write data and strobes, and its answer (response,
read data). kind: "word" (a whole-word access of the master), "bytes" (the master's write of
`data_bytes`, whose strobe it derives from the address) or "raw" (one AW + W or AR beat with
exactly this address and strobe). resp None: a bus reset flushed the access. The driver sets
`answered` when the answer is in the item."""

from __future__ import annotations

from cocotb.triggers import Event
from pyuvm import uvm_sequence_item


class AxilItem(uvm_sequence_item):
    def __init__(self, name="axil_access", addr=0, write=False, data=0, strb=0xF, kind="word",
                 data_bytes=b""):
        super().__init__(name)
        self.addr = int(addr)
        self.write = bool(write)
        self.data = int(data) & 0xFFFFFFFF
        self.strb = int(strb) & 0xF
        self.kind = kind
        self.data_bytes = bytes(data_bytes)
        self.resp: int | None = None
        self.rdata = 0
        self.answered = Event()  # set by the driver with the answer

    def __str__(self):
        what = f"write {self.data:#010x} strobe {self.strb:#x}" if self.write \
            else f"read {self.rdata:#010x}"
        return f"{self.addr:#07x} {what} resp {self.resp}"
