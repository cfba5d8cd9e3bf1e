"""Packed-struct layouts of the correlation-path interfaces, as rtl/include/acg/acg_types.svh and
rtl/pkg/acg_pkg.sv declare them, with packing to and from the flat vectors cocotb sees (the
configuration-dependent ones are CoreTypes).

A packed struct puts its first field in the most significant bits; a packed array ``[N-1:0]``
puts element 0 in the least significant bits.
"""

from __future__ import annotations

from env.common.packed_struct import PackedStruct

CHAN_CFG = PackedStruct("chan_cfg_t", [
    ("band", 1), ("code_src", 1), ("mcode_slot", 5), ("code_len", 14),
    ("lfsr_a_len", 4), ("lfsr_a_taps", 14), ("lfsr_a_init", 14), ("lfsr_a_short", 14),
    ("lfsr_b_len", 4), ("lfsr_b_taps", 14), ("lfsr_b_init", 14),
    ("boc_en", 1), ("sec_len", 8), ("sec_code", 128), ("epoch_periods", 8), ("loop_closed", 1),
])

CHAN_START = PackedStruct("chan_start_t", [
    ("start_idx", 48), ("code_chip", 14), ("code_frac", 32), ("sec_idx", 7),
    ("period_idx", 8), ("carr_phase", 32),
])

CHAN_SHADOW = PackedStruct("chan_shadow_t", [
    ("code_rate", 32), ("carr_rate", 32, True), ("profile", 3), ("tap_spacing", 2),
])

EPOCH_FLAGS = PackedStruct("epoch_flags_t", [
    ("reserved", 8), ("late_update", 1), ("partial", 1), ("acc_overflow", 1), ("overrun", 1),
    ("shadow_host", 1), ("shadow_loop", 1), ("reserved_low", 2),
])

CHAN_RDBACK = PackedStruct("chan_rdback_t", [
    ("epoch_idx", 32), ("code_chip", 14), ("code_frac", 32), ("carr_phase", 32),
    ("code_rate", 32), ("carr_rate", 32, True),
])

MCODE_WR = PackedStruct("mcode_wr_t", [("slot", 5), ("word", 7), ("chips", 32)])

# One finger function: a 3-bit weight code per delay-line tap, tap j in bits [3j+2:3j].
FINGER_FUNC = PackedStruct("finger_func_t", [("w", 3, 16, True)])


def check_widths(pairs) -> None:
    """pairs: (harness signal, PackedStruct); fails when a layout here no longer matches the
    RTL's declaration (the contract changed)."""
    for signal, struct in pairs:
        assert len(signal) == struct.width, \
            f"{struct.name}: {len(signal)} bits in the RTL, {struct.width} in the layout here"


def pack_profiles(profiles: list[list[list[int]]], cfg: dict) -> int:
    """Flat value of profiles_i[NR][NF]: profiles[p][f] is a list of 16 weights in {0,+-1,+-2}.

    Missing profiles and fingers are all-zero; profile p, finger f sits at element p*NF + f.
    """
    from env.lane.lane_cfg import WEIGHT_CODE

    nf = cfg["num_fingers"]
    word = 0
    for p, fingers in enumerate(profiles):
        for f, weights in enumerate(fingers):
            codes = [WEIGHT_CODE[w] for w in weights]
            func = sum(c << (3 * j) for j, c in enumerate(codes))
            word |= func << (48 * (p * nf + f))
    return word
