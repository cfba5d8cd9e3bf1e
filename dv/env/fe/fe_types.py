"""Bit layouts of the front end's core-side structs (acg_pkg fe_cfg_t, fe_clr_t, fe_stat_t,
band_ctrl_t, band_evt_t) as flat integers, for the front-end unit harness.

Packed structs put their first field in the most significant bits; packed arrays put element 0
in the least significant bits. fe_cfg_t happens to have the bit layout of register FE_CFG.
band_evt_t and fe_stat_t decode to BandEvt and FeStat.
"""

from __future__ import annotations

FE_CFG_BITS = 24
FE_CLR_BITS = 3
BAND_CTRL_BITS = 3
BAND_EVT_BITS = 6  # band_evt_t: stop (band_stop_e, 3 bits), running, cfg_refused, overflow_stop
HIST_COUNT_BITS = 21
FE_STAT_BITS = 4 + 32 + 32 + 48 + 48 + 32 + 2 * 16 * HIST_COUNT_BITS


def fe_clr(hist_hold=False, clr_fifo_overflow=False, clr_captured=False) -> int:
    """fe_clr_t: {hist_hold, clr_fifo_overflow, clr_captured}."""
    return (int(hist_hold) << 2) | (int(clr_fifo_overflow) << 1) | int(clr_captured)


def band_ctrl(enable: bool, port: int) -> int:
    """band_ctrl_t: {port[1:0], enable}."""
    return (port << 1) | int(enable)


def pack_array(values, bits: int) -> int:
    """A packed array of equal-width elements, element 0 in the low bits."""
    out = 0
    for k, v in enumerate(values):
        out |= (int(v) & ((1 << bits) - 1)) << (bits * k)
    return out


def unpack_array(value: int, bits: int, count: int) -> list:
    return [(value >> (bits * k)) & ((1 << bits) - 1) for k in range(count)]
