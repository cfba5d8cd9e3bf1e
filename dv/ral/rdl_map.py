"""The register map generated from rtl/regs/acg_regs.rdl (ral.acg_regs_map) read as registers
and fields, with what a register walk needs: the reset value of every field that has one, the
bits a write may change and read back, the registers that answer a write with SLVERR, and the
aligned offsets the description leaves unmapped."""

from __future__ import annotations

import dataclasses
import random

from ral import acg_regs_map as gen

MASK32 = 0xFFFFFFFF
REGION_BYTES = 0x1000
WINDOW_BYTES = 1 << 20


@dataclasses.dataclass(frozen=True)
class Field:
    name: str
    lsb: int
    width: int
    sw: str            # "r", "w" or "rw"
    w1c: bool          # write one to clear
    reset: int | None
    walk_zero: bool    # a register walk writes 0 here (an action or a checked value)
    encoding: str | None
    hw: str            # hardware access: "r", "w", "rw" or "na" (a constant)

    @property
    def mask(self) -> int:
        return ((1 << self.width) - 1) << self.lsb

    @property
    def readable(self) -> bool:
        return "r" in self.sw

    @property
    def writable(self) -> bool:
        return "w" in self.sw

    @property
    def stored(self) -> bool:
        """A software value that reads back."""
        return self.sw == "rw" and not self.w1c

    @property
    def config(self) -> bool:
        """Stored, and never changed by the hardware: reads what software last wrote."""
        return self.stored and "w" not in self.hw

    @property
    def constant(self) -> bool:
        return self.sw == "r" and self.hw == "na"


@dataclasses.dataclass(frozen=True)
class Reg:
    path: str
    addr: int
    command: bool
    volatile: bool     # changes by itself while the block is idle (a free-running counter)
    fields: tuple[Field, ...]

    def mask(self, pred) -> int:
        out = 0
        for f in self.fields:
            if pred(f):
                out |= f.mask
        return out

    @property
    def read_mask(self) -> int:
        """Bits that can read nonzero (reserved bits and write-only fields read 0)."""
        return self.mask(lambda f: f.readable)

    @property
    def writable(self) -> bool:
        """A whole-word write is accepted (else it answers SLVERR)."""
        return any(f.writable for f in self.fields)

    @property
    def stored_mask(self) -> int:
        return self.mask(lambda f: f.stored)

    @property
    def walk_mask(self) -> int:
        """Stored bits a walk may write with any value."""
        return self.mask(lambda f: f.stored and not f.walk_zero)

    @property
    def w1c_mask(self) -> int:
        return self.mask(lambda f: f.w1c)

    @property
    def hw_mask(self) -> int:
        """Readable bits the hardware owns (RO and W1C fields)."""
        return self.mask(lambda f: f.readable and not f.stored)

    @property
    def reset_mask(self) -> int:
        """Readable bits whose reset value the description gives."""
        return self.mask(lambda f: f.readable and f.reset is not None)

    @property
    def reset_value(self) -> int:
        value = 0
        for f in self.fields:
            if f.readable and f.reset is not None:
                value |= (f.reset << f.lsb) & f.mask
        return value

    def field(self, name: str) -> Field:
        for f in self.fields:
            if f.name == name:
                return f
        raise KeyError(f"{self.path} has no field {name}")


def regs(cfg_name: str) -> list[Reg]:
    """Every register of the configuration, by address."""
    return [Reg(path, addr, command, volatile, tuple(Field(*f) for f in fields))
            for path, addr, command, volatile, fields in gen.REGS[cfg_name]]


def by_path(cfg_name: str) -> dict[str, Reg]:
    return {r.path: r for r in regs(cfg_name)}


def enum(type_name: str) -> dict[str, int]:
    return dict(gen.ENUMS[type_name])


def regions(reg_list: list[Reg]) -> list[int]:
    """Base addresses of the 4 KiB regions that hold registers."""
    return sorted({r.addr & ~(REGION_BYTES - 1) for r in reg_list})


def unmapped_probes(reg_list: list[Reg], rng: random.Random, per_region: int = 24) -> list[int]:
    """Aligned addresses the description does not map: in every region that has registers,
    the words next to each register and to each run of registers, the region's last word and
    per_region random unmapped words; in the regions that have none, their first and last word
    and one random word (every region of the 1 MiB window whose first 64 KiB or every 64th)."""
    mapped = {r.addr for r in reg_list}
    out: set[int] = set()
    used = regions(reg_list)
    for base in used:
        words = [a for a in range(base, base + REGION_BYTES, 4) if a not in mapped]
        for a in words:
            if (a - 4) in mapped or (a + 4) in mapped:
                out.add(a)
        out.add(base + REGION_BYTES - 4)
        out.update(rng.sample(words, min(per_region, len(words))))
    for base in range(0, WINDOW_BYTES, REGION_BYTES):
        if base in used or (base >= 0x10000 and (base >> 12) % 64):
            continue
        out.update((base, base + REGION_BYTES - 4, base + 4 * rng.randrange(REGION_BYTES // 4)))
    return sorted(out - mapped)
