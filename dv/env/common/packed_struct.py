"""A packed-struct layout with packing to and from the flat vectors cocotb sees (the layouts
of the harness ports are built from it).

A packed struct puts its first field in the most significant bits; a packed array ``[N-1:0]``
puts element 0 in the least significant bits.
"""

from __future__ import annotations


class PackedStruct:
    """A packed struct: fields (name, width, signed) or (name, PackedStruct) or arrays.

    An array field is (name, element width, count, signed) and packs to and from a list.
    """

    def __init__(self, name: str, fields: list):
        self.name = name
        self.fields = []
        self.width = 0
        # Walk from the last field (least significant) to the first.
        for spec in reversed(fields):
            if isinstance(spec[1], PackedStruct):
                fname, sub = spec
                self.fields.append((fname, self.width, sub.width, sub, None, False))
                self.width += sub.width
            elif len(spec) == 4:
                fname, ewidth, count, signed = spec
                self.fields.append((fname, self.width, ewidth * count, None, (ewidth, count),
                                    signed))
                self.width += ewidth * count
            else:
                fname, fwidth, signed = spec if len(spec) == 3 else (*spec, False)
                self.fields.append((fname, self.width, fwidth, None, None, signed))
                self.width += fwidth
        self.fields.reverse()
        self.names = [f[0] for f in self.fields]

    def pack(self, values: dict) -> int:
        """Flat integer of the struct; missing fields are zero, unknown fields are an error."""
        unknown = set(values) - set(self.names)
        if unknown:
            raise KeyError(f"{self.name}: unknown fields {sorted(unknown)}")
        word = 0
        for fname, lsb, fwidth, sub, arr, _signed in self.fields:
            value = values.get(fname, 0)
            if sub is not None:
                raw = sub.pack(value) if isinstance(value, dict) else int(value)
            elif arr is not None:
                ewidth, count = arr
                elems = list(value) if not isinstance(value, int) else [0] * count
                if len(elems) != count:
                    raise ValueError(f"{self.name}.{fname}: {len(elems)} elements, want {count}")
                raw = 0
                for k, elem in enumerate(elems):
                    raw |= (int(elem) & ((1 << ewidth) - 1)) << (k * ewidth)
            else:
                raw = int(value)
                if raw < 0:
                    raw &= (1 << fwidth) - 1
                if raw >> fwidth:
                    raise ValueError(f"{self.name}.{fname}: {raw:#x} exceeds {fwidth} bits")
            word |= raw << lsb
        return word

    def unpack(self, word: int) -> dict:
        out = {}
        for fname, lsb, fwidth, sub, arr, signed in self.fields:
            raw = (word >> lsb) & ((1 << fwidth) - 1)
            if sub is not None:
                out[fname] = sub.unpack(raw)
            elif arr is not None:
                ewidth, count = arr
                elems = []
                for k in range(count):
                    elem = (raw >> (k * ewidth)) & ((1 << ewidth) - 1)
                    if signed and elem >> (ewidth - 1):
                        elem -= 1 << ewidth
                    elems.append(elem)
                out[fname] = elems
            else:
                if signed and raw >> (fwidth - 1):
                    raw -= 1 << fwidth
                out[fname] = raw
        return out
