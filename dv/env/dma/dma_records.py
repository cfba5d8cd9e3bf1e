"""Random inputs of the results-DMA tests: epoch outputs with their loop and lock fields (every
field of epoch_rec_in_t at random within its width), their expected epoch records from the
reference model's packing, and correlation-map and snapshot records as beat lists."""

from __future__ import annotations

import random

import acg_model
import acg_model.params as mp

from env.dma import dma_types as dt

ACC_MAX = mp.ACC_MAX
# Flag bits epoch_flags_t defines (shadow_loop .. late_update); the reserved bits stay 0.
FLAG_BITS = 0xFC


def random_epoch(rng: random.Random, cfg: dict) -> dict:
    """One epoch_rec_in_t as a dict of the epoch_out_t fields plus band and the loop and lock
    fields; signed fields are Python ints in range."""
    nf = cfg["num_fingers"]
    start = rng.getrandbits(47)

    def signed32() -> int:
        return rng.randint(-ACC_MAX, ACC_MAX)

    return {
        "chan": rng.randrange(cfg["num_channels"]),
        "epoch_idx": rng.getrandbits(32),
        "start_idx": start,
        "end_idx": start + rng.randint(1, 1 << 20),
        "flags": rng.getrandbits(8) & FLAG_BITS,
        "code_chip": rng.getrandbits(14),
        "code_frac": rng.getrandbits(32),
        "carr_phase": rng.getrandbits(32),
        "carr_cycles": rng.getrandbits(32),
        "code_rate": rng.getrandbits(32),
        "carr_rate": rng.getrandbits(32),
        "acc_i": [signed32() for _ in range(nf)],
        "acc_q": [signed32() for _ in range(nf)],
        "band": rng.randrange(cfg["num_bands"]),
        "pll_disc": signed32(),
        "fll_disc": signed32(),
        "dll_disc": signed32(),
        "lock_status": rng.getrandbits(8),
        "cn0": rng.getrandbits(16),
        "sym_end": rng.getrandbits(1),
        "sym_valid": rng.getrandbits(1),
        "sym_bit": rng.getrandbits(1),
        "sym_soft": rng.randint(-(1 << 15), (1 << 15) - 1),
        "fll_corr": rng.getrandbits(1),
        "carr_corr": signed32(),
    }


def epoch_record(rec: dict, cfg: dict) -> bytes:
    """The record the reference model packs for an epoch input (formats page, "Epoch
    record")."""
    return acg_model.pack_epoch_record(
        rec, cfg["num_fingers"], band=rec["band"], lock_status=rec["lock_status"], cn0=rec["cn0"],
        pll_disc=rec["pll_disc"], fll_disc=rec["fll_disc"], dll_disc=rec["dll_disc"],
        sym_end=rec["sym_end"], sym_valid=rec["sym_valid"], sym_bit=rec["sym_bit"],
        sym_soft=rec["sym_soft"], fll_corr=rec["fll_corr"])


def epoch_port_value(rec: dict, cfg: dict) -> int:
    return dt.pack_epoch_rec_in(rec, cfg)


def random_beats(rng: random.Random, rec_type: int, beats: int) -> list[int]:
    """A correlation-map or snapshot record of `beats` beats: the record type in the low byte
    of the header beat, every other bit at random."""
    header = (rng.getrandbits(dt.BEAT_BITS) & ~0xFF) | rec_type
    return [header] + [rng.getrandbits(dt.BEAT_BITS) for _ in range(beats - 1)]


REC_CORR_MAP = 0x02
REC_SNAPSHOT = 0x03
