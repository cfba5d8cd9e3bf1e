"""Epoch records as they land in system memory (formats page, "Epoch record").

A record is 4 + num_fingers / 2 beats of 16 bytes, each beat a little-endian 128-bit value.
Fields the lane does not produce (band, the lock unit's lock status, C/N0 and symbol fields,
the loop engine's discriminators) are arguments, 0 when not given.
"""

from __future__ import annotations

from . import params


def epoch_record_beats(num_fingers: int) -> int:
    if num_fingers % 2:
        raise ValueError("num_fingers must be even")
    return 4 + num_fingers // 2


def _field(value: int, lsb: int, width: int) -> int:
    value = int(value)
    if not -(1 << width) < value < (1 << width):
        raise ValueError(f"value {value} does not fit {width} bits")
    return (value & ((1 << width) - 1)) << lsb


def pack_epoch_record(epoch_out: dict, num_fingers: int, *, band: int = 0,
                      lock_status: int = 0, cn0: int = 0, pll_disc: int = 0,
                      fll_disc: int = 0, dll_disc: int = 0, sym_end: int = 0,
                      sym_valid: int = 0, sym_bit: int = 0, sym_soft: int = 0,
                      fll_corr: int = 0) -> bytes:
    """Bytes of the epoch record of one epoch output (an epoch_out_t dict; its run generation
    "gen" is 0 when absent)."""
    beats = [0] * epoch_record_beats(num_fingers)
    beats[0] = (_field(params.REC_EPOCH, 0, 8)
                | _field(epoch_out["chan"], 8, 8)
                | _field(epoch_out["flags"], 16, 16)
                | _field(epoch_out["epoch_idx"], 32, 32)
                | _field(epoch_out["start_idx"], 64, 48)
                | _field(band, 112, 8)
                | _field(lock_status, 120, 8))
    beats[1] = (_field(epoch_out["end_idx"], 0, 48)
                | _field(epoch_out["code_chip"], 48, 14)
                | _field(epoch_out["code_frac"], 64, 32)
                | _field(epoch_out["carr_phase"], 96, 32))
    beats[2] = (_field(epoch_out["carr_cycles"], 0, 32)
                | _field(epoch_out["code_rate"], 32, 32)
                | _field(epoch_out["carr_rate"], 64, 32)
                | _field(cn0, 96, 16))
    beats[3] = (_field(pll_disc, 0, 32)
                | _field(fll_disc, 32, 32)
                | _field(dll_disc, 64, 32)
                | _field(epoch_out.get("gen", 0), 96, 4)
                | _field(sym_end, 100, 1)
                | _field(sym_valid, 101, 1)
                | _field(sym_bit, 102, 1)
                | _field(sym_soft, 103, 16)
                | _field(fll_corr, 119, 1))
    acc_i = list(epoch_out["acc_i"])
    acc_q = list(epoch_out["acc_q"])
    if len(acc_i) != num_fingers or len(acc_q) != num_fingers:
        raise ValueError(f"epoch output has {len(acc_i)} fingers, record has {num_fingers}")
    for f in range(num_fingers):
        lsb = 64 * (f % 2)
        beats[4 + f // 2] |= _field(acc_i[f], lsb, 32) | _field(acc_q[f], lsb + 32, 32)
    return b"".join(beat.to_bytes(params.BEAT_BYTES, "little") for beat in beats)


def unpack_epoch_record(data: bytes, num_fingers: int) -> dict:
    """Fields of an epoch record: the epoch_out_t fields plus type, band, lock_status, cn0,
    pll_disc, fll_disc, dll_disc (discriminators and accumulators as signed 32-bit), the
    symbol fields (sym_soft signed) and fll_corr."""
    n_beats = epoch_record_beats(num_fingers)
    if len(data) != n_beats * params.BEAT_BYTES:
        raise ValueError(f"an epoch record of {num_fingers} fingers is {n_beats} beats")
    beats = [int.from_bytes(data[params.BEAT_BYTES * b:params.BEAT_BYTES * (b + 1)], "little")
             for b in range(n_beats)]

    def get(beat: int, lsb: int, width: int) -> int:
        return (beats[beat] >> lsb) & ((1 << width) - 1)

    return {
        "type": get(0, 0, 8),
        "chan": get(0, 8, 8),
        "flags": get(0, 16, 16),
        "epoch_idx": get(0, 32, 32),
        "start_idx": get(0, 64, 48),
        "band": get(0, 112, 8),
        "lock_status": get(0, 120, 8),
        "end_idx": get(1, 0, 48),
        "code_chip": get(1, 48, 14),
        "code_frac": get(1, 64, 32),
        "carr_phase": get(1, 96, 32),
        "carr_cycles": get(2, 0, 32),
        "code_rate": get(2, 32, 32),
        "carr_rate": get(2, 64, 32),
        "cn0": get(2, 96, 16),
        "reserved_cn0": get(2, 112, 16),
        "pll_disc": params.to_signed(get(3, 0, 32), 32),
        "fll_disc": params.to_signed(get(3, 32, 32), 32),
        "dll_disc": params.to_signed(get(3, 64, 32), 32),
        "gen": get(3, 96, 4),
        "sym_end": get(3, 100, 1),
        "sym_valid": get(3, 101, 1),
        "sym_bit": get(3, 102, 1),
        "sym_soft": params.to_signed(get(3, 103, 16), 16),
        "fll_corr": get(3, 119, 1),
        "reserved": get(3, 120, 8),
        "acc_i": [params.to_signed(get(4 + f // 2, 64 * (f % 2), 32), 32)
                  for f in range(num_fingers)],
        "acc_q": [params.to_signed(get(4 + f // 2, 64 * (f % 2) + 32, 32), 32)
                  for f in range(num_fingers)],
    }
