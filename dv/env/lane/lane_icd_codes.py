"""Spreading-code figures typed from the interface specifications, and a plain generator for them.

The figures are the few the code-generator tests need, typed by hand and cited by title and
section; the generator below is written from the specifications' register descriptions only (it
shares nothing with the reference model) and gives the expected chips that the typed figures
cannot give directly.

* GPS L1 C/A: IS-GPS-200, "Navstar GPS Space Segment/Navigation User Interfaces", section
  3.3.2.3 and table 3-Ia (code phase assignments): the G2 delay of each PRN and the first 10
  chips of each code in octal (the first chip is the most significant bit).
* GPS L5: IS-GPS-705, "Navstar GPS Space Segment/User Segment L5 Interfaces", section 3.3.2.2
  and tables 3-Ia and 3-Ib (code phase assignments): XA and XB polynomials, the 8,190-chip XA
  short cycle, the XB code advance and the initial XB state of a few PRNs (stages 1 to 13, left
  to right); section 3.3.2.2 also gives the Neuman-Hoffman codes NH10 and NH20.
* Galileo E5a: "European GNSS (Galileo) Open Service Signal-In-Space Interface Control
  Document", section 3.4 (primary codes: the E5a register polynomials and the octal start values
  of register 2 per PRN, register 1 all ones; the register content written with stage 14 as the
  most significant octal digit bit) and the E5a-I secondary code CS20 (hexadecimal 842E9).
"""

from __future__ import annotations

# ---- GPS L1 C/A (IS-GPS-200, table 3-Ia) ------------------------------------------------------
CA_CODE_LEN = 1023
CA_G1_TAPS = (3, 10)                 # G1 = 1 + x^3 + x^10
CA_G2_TAPS = (2, 3, 6, 8, 9, 10)     # G2 = 1 + x^2 + x^3 + x^6 + x^8 + x^9 + x^10
CA_G2_DELAY = {
    1: 5, 2: 6, 3: 7, 4: 8, 5: 17, 6: 18, 7: 139, 8: 140, 9: 141, 10: 251,
    11: 252, 12: 254, 13: 255, 14: 256, 15: 257, 16: 258, 17: 469, 18: 470, 19: 471, 20: 472,
    21: 473, 22: 474, 23: 509, 24: 512, 25: 513, 26: 514, 27: 515, 28: 516, 29: 859, 30: 860,
    31: 861, 32: 862,
}
CA_FIRST10_OCTAL = {
    1: 0o1440, 2: 0o1620, 3: 0o1710, 4: 0o1744, 5: 0o1133, 6: 0o1455, 7: 0o1131, 8: 0o1454,
    9: 0o1626, 10: 0o1504, 11: 0o1642, 12: 0o1750, 13: 0o1764, 14: 0o1772, 15: 0o1775,
    16: 0o1776, 17: 0o1156, 18: 0o1467, 19: 0o1633, 20: 0o1715, 21: 0o1746, 22: 0o1763,
    23: 0o1063, 24: 0o1706, 25: 0o1743, 26: 0o1761, 27: 0o1770, 28: 0o1774, 29: 0o1127,
    30: 0o1453, 31: 0o1625, 32: 0o1712,
}

# ---- GPS L5 (IS-GPS-705, tables 3-Ia and 3-Ib) -------------------------------------------------
L5_CODE_LEN = 10230
L5_STAGES = 13
L5_XA_TAPS = (9, 10, 12, 13)                  # XA = 1 + x^9 + x^10 + x^12 + x^13
# XB = 1 + x + x^3 + x^4 + x^6 + x^7 + x^8 + x^12 + x^13
L5_XB_TAPS = (1, 3, 4, 6, 7, 8, 12, 13)
L5_XA_SHORT = 8190                            # XA reset to all ones after 8,190 chips
L5_I5_ADVANCE = {1: 266, 2: 365, 3: 804, 4: 1138}
L5_Q5_ADVANCE = {1: 1701, 2: 323, 3: 5292}
L5_I5_XB_INIT = {1: "0101011100100", 2: "1100000110101", 3: "0100000001000"}
L5_Q5_XB_INIT = {1: "1001011001100", 2: "0100011110110", 3: "1111000100011"}
NH10 = "0000110101"
NH20 = "00000100110101001110"

# ---- Galileo E5a (OS SIS ICD, section 3.4) -----------------------------------------------------
E5A_CODE_LEN = 10230
E5A_STAGES = 14
E5A_REG1_POLY_OCTAL = 0o40503   # 1 + x + x^6 + x^8 + x^14
E5A_REG2_POLY_OCTAL = 0o50661   # 1 + x^4 + x^5 + x^7 + x^8 + x^12 + x^14
E5A_I_START_OCTAL = {1: 0o30305, 2: 0o14234, 3: 0o27213, 4: 0o20577, 5: 0o23312}
E5A_Q_START_OCTAL = {1: 0o25652, 2: 0o05142, 3: 0o24723, 4: 0o31751, 5: 0o27366}
E5A_I_SECONDARY_HEX = (0x842E9, 20)


def taps_of_poly(poly_octal: int, stages: int) -> tuple[int, ...]:
    """Feedback stages of a polynomial written in octal with x^stages as its top bit."""
    return tuple(k for k in range(1, stages + 1) if (poly_octal >> k) & 1)


def stage_mask(stages_left_to_right: str) -> int:
    """Register state with bit k-1 = stage k from a string of stages 1, 2, ... left to right."""
    return sum(int(ch) << k for k, ch in enumerate(stages_left_to_right))


def hex_chips(value: int, length: int) -> list[int]:
    """Chips of a code written in hexadecimal, first chip the most significant bit."""
    return [(value >> (length - 1 - k)) & 1 for k in range(length)]


def fibonacci(stages: int, taps, state: int, n: int, short: int = 0) -> list[int]:
    """Output of stage `stages` of a Fibonacci register over n steps (stage 1 the input).

    state has bit k-1 = stage k; with short > 0 the register returns to its start state after
    every `short` steps.
    """
    start = state
    out = []
    for step in range(n):
        if short and step and step % short == 0:
            state = start
        out.append((state >> (stages - 1)) & 1)
        feedback = 0
        for k in taps:
            feedback ^= (state >> (k - 1)) & 1
        state = ((state << 1) | feedback) & ((1 << stages) - 1)
    return out


def advance(stages: int, taps, state: int, steps: int) -> int:
    """Register state after `steps` steps."""
    for _ in range(steps):
        feedback = 0
        for k in taps:
            feedback ^= (state >> (k - 1)) & 1
        state = ((state << 1) | feedback) & ((1 << stages) - 1)
    return state


def ca_chips(prn: int) -> list[int]:
    """C/A code of a PRN from G1 and the G2 delay of table 3-Ia."""
    ones = (1 << 10) - 1
    g1 = fibonacci(10, CA_G1_TAPS, ones, CA_CODE_LEN)
    g2 = fibonacci(10, CA_G2_TAPS, ones, CA_CODE_LEN)
    delay = CA_G2_DELAY[prn]
    return [g1[i] ^ g2[(i - delay) % CA_CODE_LEN] for i in range(CA_CODE_LEN)]


def ca_b_init(prn: int) -> int:
    """Start state of a 10-stage register that outputs G2 delayed by the PRN's delay."""
    return advance(10, CA_G2_TAPS, (1 << 10) - 1, CA_CODE_LEN - CA_G2_DELAY[prn])


def ca_first10(prn: int) -> list[int]:
    return hex_chips(CA_FIRST10_OCTAL[prn], 10)


def l5_chips(xb_init: int, n: int = L5_CODE_LEN) -> list[int]:
    xa = fibonacci(L5_STAGES, L5_XA_TAPS, (1 << L5_STAGES) - 1, n, short=L5_XA_SHORT)
    xb = fibonacci(L5_STAGES, L5_XB_TAPS, xb_init, n)
    return [a ^ b for a, b in zip(xa, xb)]


def e5a_chips(start_octal: int, n: int = E5A_CODE_LEN) -> list[int]:
    reg1 = fibonacci(E5A_STAGES, taps_of_poly(E5A_REG1_POLY_OCTAL, E5A_STAGES),
                     (1 << E5A_STAGES) - 1, n)
    reg2 = fibonacci(E5A_STAGES, taps_of_poly(E5A_REG2_POLY_OCTAL, E5A_STAGES), start_octal, n)
    return [a ^ b for a, b in zip(reg1, reg2)]


def lfsr_gen_cfg(a_len, a_taps, a_init, b_len, b_taps, b_init, a_short, code_len) -> dict:
    """The chan_cfg_t generator fields of a dual-LFSR code."""
    return {
        "code_src": 0, "code_len": code_len,
        "lfsr_a_len": a_len, "lfsr_a_taps": sum(1 << (k - 1) for k in a_taps),
        "lfsr_a_init": a_init, "lfsr_a_short": a_short,
        "lfsr_b_len": b_len, "lfsr_b_taps": sum(1 << (k - 1) for k in b_taps),
        "lfsr_b_init": b_init,
    }


def ca_gen_cfg(prn: int) -> dict:
    return lfsr_gen_cfg(10, CA_G1_TAPS, (1 << 10) - 1, 10, CA_G2_TAPS, ca_b_init(prn), 0,
                        CA_CODE_LEN)


def l5_gen_cfg(xb_init: int) -> dict:
    full = (1 << L5_STAGES) - 1
    return lfsr_gen_cfg(L5_STAGES, L5_XA_TAPS, full, L5_STAGES, L5_XB_TAPS, xb_init,
                        L5_XA_SHORT, L5_CODE_LEN)


def e5a_gen_cfg(start_octal: int) -> dict:
    full = (1 << E5A_STAGES) - 1
    return lfsr_gen_cfg(E5A_STAGES, taps_of_poly(E5A_REG1_POLY_OCTAL, E5A_STAGES), full,
                        E5A_STAGES, taps_of_poly(E5A_REG2_POLY_OCTAL, E5A_STAGES), start_octal,
                        0, E5A_CODE_LEN)
