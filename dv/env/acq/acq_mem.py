"""System memory of the acquisition tests as the DMA read client sees it: a bytearray (the
address taken modulo its size, so that bases may carry any value in the high address bits)
with read errors injected per request."""

from __future__ import annotations

import dataclasses


@dataclasses.dataclass
class ReadErrorRule:
    """Requests whose first byte lies in [lo, hi) answer resp (2 SLVERR, 3 DECERR) on beat
    `beat` (None: every beat), at most `times` times (None: always)."""
    lo: int
    hi: int
    resp: int
    beat: int | None = None
    times: int | None = None


class AcqMem:
    def __init__(self, size: int = 1 << 20):
        self.size = size
        self.data = bytearray(size)
        self.rules: list[ReadErrorRule] = []

    def _off(self, addr: int) -> int:
        return addr % self.size

    def write(self, addr: int, data: bytes) -> None:
        for k, byte in enumerate(bytes(data)):
            self.data[self._off(addr + k)] = byte

    def read(self, addr: int, length: int) -> bytes:
        off = self._off(addr)
        if off + length <= self.size:
            return bytes(self.data[off:off + length])
        return bytes(self.data[self._off(addr + k)] for k in range(length))

    def __getitem__(self, key):
        """Byte slices by absolute address, for the reference model's code load."""
        if isinstance(key, slice):
            return self.read(key.start, key.stop - key.start)
        return self.data[self._off(key)]

    def add_error(self, lo: int, hi: int, resp: int, beat: int | None = None,
                  times: int | None = None) -> ReadErrorRule:
        rule = ReadErrorRule(lo, hi, resp, beat, times)
        self.rules.append(rule)
        return rule

    def clear_errors(self) -> None:
        self.rules.clear()

    def error_for(self, addr: int, consume: bool = True) -> ReadErrorRule | None:
        """The rule that answers a request at addr, if any (consumed once if limited)."""
        for rule in self.rules:
            if rule.lo <= addr < rule.hi and (rule.times is None or rule.times > 0):
                if consume and rule.times is not None:
                    rule.times -= 1
                return rule
        return None

    def would_fail(self, addr: int, length: int) -> ReadErrorRule | None:
        """A rule hit by any request starting in [addr, addr + length) (no consumption)."""
        for rule in self.rules:
            if rule.lo < addr + length and addr < rule.hi and (rule.times is None or rule.times):
                return rule
        return None
