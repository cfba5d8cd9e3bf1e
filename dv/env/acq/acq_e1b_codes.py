"""Galileo E1-B primary codes of two satellites, read from the fixture file
dv/tests/fixtures/galileo_e1b_codes.txt (the table of the Galileo Open Service interface
control document, annex on the E1 primary codes; the file's header says where it was taken
from). They are memory codes: no generator produces them, so the acquisition tests write their
chips to system memory.

Each code is balanced (2,046 ones); chips() checks that and the length."""

from __future__ import annotations

from pathlib import Path

import numpy as np

_FIXTURE = Path(__file__).resolve().parents[2] / "tests" / "fixtures" / "galileo_e1b_codes.txt"

E1B_CODE_LEN = 4092
E1B_CHIP_RATE_HZ = 1.023e6


def _load_codes() -> dict[int, str]:
    """The hexadecimal codes of the fixture file, by PRN."""
    codes = {}
    for line in _FIXTURE.read_text().splitlines():
        if line and not line.startswith("#"):
            prn, digits = line.split()
            codes[int(prn)] = digits
    return codes


E1B_HEX = _load_codes()


def e1b_chips(prn: int) -> np.ndarray:
    """The 4,092 chips (0/1, 1 meaning -1) of the E1-B code of satellite prn."""
    if prn not in E1B_HEX:
        raise ValueError(f"E1-B code of PRN {prn} not typed (have {sorted(E1B_HEX)})")
    digits = E1B_HEX[prn]
    chips = np.array([(int(d, 16) >> (3 - k)) & 1 for d in digits for k in range(4)],
                     dtype=np.uint8)
    if len(chips) != E1B_CODE_LEN or int(chips.sum()) != E1B_CODE_LEN // 2:
        raise ValueError(f"E1-B PRN {prn}: {len(chips)} chips, {int(chips.sum())} ones")
    return chips


def memory_bytes(chips) -> bytes:
    """The chips as the descriptor's memory code stores them: chip k in bit k mod 8 of byte
    k / 8, the last byte padded with zero bits."""
    return np.packbits(np.asarray(chips, dtype=np.uint8), bitorder="little").tobytes()
