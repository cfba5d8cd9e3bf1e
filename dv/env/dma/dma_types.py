"""Bit layouts of the results-DMA harness ports (dv/tb/dma/acg_tb_dma.sv).

Packed structs reach cocotb as one flat vector, the first member in the most significant bits.
The layouts below follow the typedefs of acg/acg_types.svh (epoch_out_t, epoch_rec_in_t,
rec_beat_t, dma_rd_req_t, dma_rd_rsp_t) and acg/typedef.svh (the AXI4 AW, AR and B payloads),
with the configuration-dependent widths taken from the configuration dict.
"""

from __future__ import annotations

from env.dma.axi_addr import AxiAddr
from env.dma.rd_rsp import RdRsp

BEAT_BITS = 128
BEAT_BYTES = 16
MASK32 = (1 << 32) - 1


def chan_width(cfg: dict) -> int:
    return (cfg["num_channels"] - 1).bit_length()


def _epoch_out_fields(cfg: dict) -> list[tuple[str, int]]:
    nf = cfg["num_fingers"]
    return [("chan", chan_width(cfg)), ("band", 1), ("gen", 4), ("epoch_idx", 32),
            ("start_idx", 48), ("end_idx", 48),
            ("flags", 16), ("code_chip", 14), ("code_frac", 32), ("carr_phase", 32),
            ("carr_cycles", 32), ("code_rate", 32), ("carr_rate", 32),
            ("acc_i", 32 * nf), ("acc_q", 32 * nf)]


# Members of epoch_rec_in_t after the epoch output, most significant first. The band is a
# member of both the epoch output and the record input; the tests drive both with the band of
# the record.
_REC_IN_TAIL = [("rec_band", 1), ("pll_disc", 32), ("fll_disc", 32), ("dll_disc", 32),
                ("lock_status", 8), ("cn0", 16), ("sym_end", 1), ("sym_valid", 1), ("sym_bit", 1),
                ("sym_soft", 16), ("fll_corr", 1), ("carr_corr", 32)]


def epoch_rec_in_bits(cfg: dict) -> int:
    return sum(w for _, w in _epoch_out_fields(cfg)) + sum(w for _, w in _REC_IN_TAIL)


def _pack_fields(fields: list[tuple[str, int]], values: dict) -> int:
    word = 0
    for name, width in fields:
        value = int(values[name])
        if not -(1 << width) < value < (1 << width):
            raise ValueError(f"{name} = {value} does not fit {width} bits")
        word = (word << width) | (value & ((1 << width) - 1))
    return word


def _pack_array(values, width: int) -> int:
    """A packed array [n-1:0] of width-bit elements: element 0 in the low bits."""
    word = 0
    for index, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (width * index)
    return word


def pack_epoch_rec_in(rec: dict, cfg: dict) -> int:
    """Flat value of one epoch_rec_in_t: rec holds the epoch_out_t fields (acc_i and acc_q as
    lists, signed) and band, pll_disc, fll_disc, dll_disc and the lock_info_t fields
    (lock_status, cn0, sym_end, sym_valid, sym_bit, sym_soft, fll_corr, carr_corr)."""
    values = dict(rec)
    values.setdefault("gen", 0)
    values["rec_band"] = rec["band"]
    values["acc_i"] = _pack_array(rec["acc_i"], 32)
    values["acc_q"] = _pack_array(rec["acc_q"], 32)
    for key in ("pll_disc", "fll_disc", "dll_disc", "carr_corr"):
        values[key] = int(rec[key]) & MASK32
    values["sym_soft"] = int(rec["sym_soft"]) & 0xFFFF
    return _pack_fields(_epoch_out_fields(cfg) + _REC_IN_TAIL, values)


def pack_rec_beat(data: int, last: bool) -> int:
    """rec_beat_t: data above the end-of-record marker."""
    return (int(data) << 1) | int(bool(last))


def pack_rd_req(addr: int, beats: int) -> int:
    """dma_rd_req_t: 40-bit address above an 8-bit beat count."""
    return (int(addr) << 8) | (int(beats) & 0xFF)


def unpack_rd_rsp(value: int) -> RdRsp:
    """dma_rd_rsp_t: data, resp[1:0], last."""
    value = int(value)
    return RdRsp(data=value >> 3, resp=(value >> 1) & 3, last=bool(value & 1))


AXI_ID_WIDTH = 2
AXI_ADDR_WIDTH = 40

_ADDR_FIELDS = [("id", AXI_ID_WIDTH), ("addr", AXI_ADDR_WIDTH), ("len", 8),
                ("size", 3), ("burst", 2), ("lock", 1), ("cache", 4), ("prot", 3), ("qos", 4)]


def unpack_axi_addr(value: int) -> AxiAddr:
    value = int(value)
    out = {}
    for name, width in reversed(_ADDR_FIELDS):
        out[name] = value & ((1 << width) - 1)
        value >>= width
    return AxiAddr(**out)


def unpack_axi_b(value: int) -> tuple[int, int]:
    """(id, resp) of an axi_b_t."""
    value = int(value)
    return value >> 2, value & 3
