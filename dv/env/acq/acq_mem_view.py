"""The reference model's view of the test memory: read(addr, length) returns the bytes, or
raises the model's AcqReadError when an injected error rule covers the read (without using up
a limited rule, which belongs to the memory agent)."""

from __future__ import annotations

from acg_model.acq_dwell import AcqReadError


class AcqMemView:
    def __init__(self, mem):
        self.mem = mem

    def read(self, addr: int, length: int) -> bytes:
        rule = self.mem.would_fail(addr, length)
        if rule is not None:
            raise AcqReadError(max(addr, rule.lo), rule.resp)
        return self.mem.read(addr, length)
