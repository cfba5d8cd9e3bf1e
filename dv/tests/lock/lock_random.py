"""Random channel mixes of the lock unit's tests: parameters of every mode, signals of every
kind (noise alone, 25 to 55 dB-Hz, small and sideband frequency errors, saturating prompts) and
short global settings so that bit sync, the C/N0 estimate and the false-lock decision all act
within a few hundred epochs."""

from __future__ import annotations

from acg_model import lock


def random_params(rng, nf, sigma):
    mode = rng.choice([0, 1, 1, 2, 2])
    if mode == 1:
        L = M = rng.choice([4, 5, 10, 20])
    else:
        L = rng.randrange(1, 21)
        M = rng.choice([L if L >= 2 else 2, rng.randrange(2, 21)])
    return dict(enable=int(rng.random() < 0.92), fl_en=rng.randrange(2), fl_auto=rng.randrange(2),
                mode=mode, fp=rng.randrange(nf),
                ps=rng.choice([lock.prompt_shift_for(sigma)] * 4 + [0, 1, 12, 31]),
                win=M, sym_len=L, sym_ofs=rng.randrange(L),
                cn0_ofs=rng.choice([7680, 7680, 6139, rng.randrange(1 << 16)]),
                corr=rng.randrange(-(1 << 31), 1 << 31))


def random_globals(rng):
    """{offset: word} of short, random global parameters."""
    return {
        lock.REG_LOCK_K1: rng.choice([1619, 4000, 65535, 1, 0]),
        lock.REG_LOCK_K2: rng.choice([43647, 32768, 65535, 0]),
        lock.REG_LOCK_CNT: rng.randrange(0, 30) | rng.randrange(0, 40) << 16,
        lock.REG_CN0_CFG: rng.randrange(8) | rng.randrange(0, 4) << 8,
        lock.REG_CL_THR: rng.randrange(0, 12000),
        lock.REG_BSYNC_CFG: rng.randrange(16) | rng.randrange(16) << 4 | rng.randrange(4) << 8,
        lock.REG_FLOCK_CFG: rng.randrange(4) | rng.randrange(16) << 8,
        lock.REG_LOCK_IRQ_MASK: rng.randrange(64),
    }


def random_signal_kw(rng, prm):
    bit_epochs = prm["sym_len"] if prm["mode"] else 20
    kind = rng.random()
    kw = dict(bit_epochs=bit_epochs, bit_offset=rng.randrange(bit_epochs),
              phase0=rng.random(), jitter_cycles=rng.choice([0.0, 0.002]))
    if kind < 0.12:
        kw["cn0_dbhz"] = None
    else:
        kw["cn0_dbhz"] = rng.uniform(25.0, 55.0)
        kw["freq_hz"] = rng.choice([0.0, 0.0, 3.0, -7.0, 25.0, -25.0, 120.0])
    if rng.random() < 0.3:
        kw["bits"] = "pilot"
    return kw
