"""Registers of uncertain value for the acg_top reset test: per address, the values a
register may hold after a reset that overlapped a write to it; the next read resolves the
value against them (or against the register shadow when none is pending)."""

from __future__ import annotations

from env.regs.reg_shadow import RegShadow


class Uncertain:
    """Per address: the values a register may hold after a reset that overlapped a write."""

    def __init__(self):
        self.allowed: dict[int, set[int]] = {}

    def add(self, addr: int, values) -> None:
        self.allowed.setdefault(addr, set()).update(values)

    def resolve(self, shadow: RegShadow, addr: int, got: int, when: str) -> None:
        if addr in self.allowed:
            allowed = self.allowed.pop(addr)
            if got not in allowed:
                text = f"{when}: {shadow.regs[addr].name} reads {got:#x}, not one of " \
                    f"{sorted(hex(v) for v in allowed)}"
                if shadow.fail is None:
                    raise AssertionError(text)
                shadow.fail(text)
            shadow.set(addr, got)
        else:
            shadow.check(addr, got, when)
