"""One AXI4 handshake seen by the memory agent's passive monitor: the channel (aw, w, b, ar or
r), its payload fields and the bus cycle and time of the handshake."""

from __future__ import annotations

from pyuvm import uvm_sequence_item


class AxiXferItem(uvm_sequence_item):
    FIELDS = ("id", "addr", "len", "size", "burst", "lock", "cache", "prot", "qos", "strb",
              "last", "resp")

    def __init__(self, name="axi_xfer", kind="aw", cycle=-1, time_ps=-1, **fields):
        super().__init__(name)
        self.kind = kind
        self.cycle = cycle
        self.time_ps = time_ps
        for key in self.FIELDS:
            setattr(self, key, int(fields.get(key, 0)))

    @property
    def beats(self) -> int:
        return self.len + 1

    def __str__(self):
        if self.kind in ("aw", "ar"):
            return f"{self.kind} id {self.id} {self.addr:#x}+{self.beats}@{self.cycle}"
        return f"{self.kind} id {self.id} resp {self.resp} last {self.last}@{self.cycle}"
