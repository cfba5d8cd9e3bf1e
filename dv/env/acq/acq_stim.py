"""Stimulus of the acquisition tests: random short LFSR codes and memory codes as descriptor
code descriptions, their chips, and quantized composite band signals from the model's signal
generator (floating point, not part of the bit-exact path)."""

from __future__ import annotations

import numpy as np

from acg_model import codes as mcodes
from acg_model import signals as msig
from acg_model.acq_desc import CodeDesc

BAND_FS_HZ = 4.092e6      # L1/E1 band rate of the tests: four samples per C/A chip
CHIP_RATE_HZ = 1.023e6

def lfsr_code(rng, code_len: int, **fields) -> CodeDesc:
    """A dual-LFSR code of code_len chips (32 .. 255 in the tests) with random taps and
    initial states, registers of at least six stages (the code generator's limits)."""
    stages = max(6, int(code_len).bit_length())

    def taps():
        return rng.randrange(1, 1 << stages) | (1 << (stages - 1))
    return CodeDesc(code_src=0, code_len=code_len, lfsr_a_len=stages, lfsr_a_taps=taps(),
                    lfsr_a_init=rng.randrange(1, 1 << stages), lfsr_a_short=0,
                    lfsr_b_len=stages, lfsr_b_taps=taps(),
                    lfsr_b_init=rng.randrange(1, 1 << stages), **fields)

def memory_code(rng, mem, addr: int, code_len: int, **fields) -> CodeDesc:
    """A memory code of random chips written at addr (16-byte aligned)."""
    nbytes = -(-code_len // 8)
    mem.write(addr, bytes(rng.randrange(256) for _ in range(nbytes)))
    return CodeDesc.memory(addr, code_len, **fields)

def code_chips(code: CodeDesc, mem=None) -> np.ndarray:
    """One period of a code description's chips (0/1)."""
    if int(code.code_src) == 0:
        return mcodes.gold_chips(code.gen_cfg())
    raw = mem.read(int(code.mcode_addr), -(-int(code.code_len) // 8))
    bits = np.unpackbits(np.frombuffer(raw, dtype=np.uint8), bitorder="little")
    return bits[:int(code.code_len)].astype(np.uint8)

def code_rate_word(doppler_hz: float = 0.0, fs_hz: float = BAND_FS_HZ) -> int:
    """code_rate (chips per band sample x 2^32) of a C/A-rate code with its code Doppler."""
    rate = CHIP_RATE_HZ * (1.0 + doppler_hz / msig.GPS_L1_HZ) / fs_hz
    return int(round(rate * 2**32))

def carrier_word(freq_hz: float, fs_hz: float = BAND_FS_HZ) -> int:
    """Signed carrier-rate word (cycles per band sample x 2^32) as a 32-bit pattern."""
    return int(round(freq_hz / fs_hz * 2**32)) & 0xFFFF_FFFF

def band_signal(sats: list[dict], n_samples: int, comp_bits: int, seed: int,
                noise_sigma: float = 1.0, scale: float = 1.5, if_hz: float = 0.0,
                fs_hz: float = BAND_FS_HZ):
    """I and Q band samples (integer levels) of a composite signal. Each sat dict: chips,
    code_phase_chips, doppler_hz, amplitude (and optional boc, carrier_phase_cycles). The
    signal is quantized to 2-bit levels (+-1, +-3) for 3-bit storage and 4-bit levels
    (+-1 .. +-15) for 5-bit storage."""
    satellites = [msig.Satellite(chips=s["chips"], chip_rate_hz=CHIP_RATE_HZ,
                                 code_phase_chips=s.get("code_phase_chips", 0.0),
                                 doppler_hz=s.get("doppler_hz", 0.0),
                                 amplitude=s.get("amplitude", 1.0), boc=s.get("boc", False),
                                 carrier_phase_cycles=s.get("carrier_phase_cycles", 0.0))
                  for s in sats]
    x = msig.composite(satellites, fs_hz, n_samples, noise_sigma, seed, if_hz)
    bits = 2 if comp_bits <= 3 else 4
    ic, qc = msig.quantize_signmag(x, bits, scale)
    return msig.signmag_levels(ic, bits), msig.signmag_levels(qc, bits)

def random_band(rng, n_samples: int, comp_bits: int):
    """Uniformly random stored samples over the full range of the storage width."""
    lim = (1 << (comp_bits - 1)) - 1
    gen = np.random.default_rng(rng.randrange(1 << 30))
    return (gen.integers(-lim, lim + 1, n_samples), gen.integers(-lim, lim + 1, n_samples))


def dwell_span(acq, desc) -> int:
    """Band samples one dwell of desc reads: A (N T + T - 1)."""
    return desc.A * (desc.N * acq.T + acq.T - 1)


def random_desc(rng, acq, *, tag: int, codes: list, band_len: int, rate: int | None = None,
                groups: int = 0, dopp_hz: float = 0.0, **fields):
    """A random legal descriptor over the first band_len samples of band 0: counts, phase
    count, map shift, thresholds, Doppler grid around dopp_hz, replica phase and start index
    drawn at random; `fields` override any field."""
    from acg_model.acq_desc import Descriptor

    rate = rng.randrange(3) if rate is None else rate
    G = 1 << groups
    H = acq.H(groups)
    ncoh = fields.pop("ncoh", rng.randint(1, 4))
    ncnc = fields.pop("ncnc", rng.randint(1, 3))
    desc = Descriptor(tag=tag, prio=rng.randrange(8), band=0, rate=rate, groups=groups,
                      map_dump=1, ncoh=ncoh, ncnc=ncnc,
                      phase_count=rng.randint(1, H), map_shift=rng.randrange(6),
                      thr=rng.choice((48, 80, 160)), qthr=(rng.randrange(60, 260) >> rate),
                      dopp_centre=carrier_word(dopp_hz + rng.uniform(-300, 300)),
                      dopp_step=carrier_word(rng.choice((250.0, 500.0, 1000.0, -500.0))),
                      code_rate=code_rate_word(dopp_hz))
    codes = list(codes)[:G] + [CodeDesc() for _ in range(4 - min(G, len(codes)))]
    desc.codes = codes
    desc.rho_chip = rng.randrange(min(int(c.code_len) for c in codes[:G]))
    desc.rho_frac = rng.randrange(1 << 32)
    for name, value in fields.items():
        setattr(desc, name, value)
    span = dwell_span(acq, desc)
    if "start_idx" not in fields:
        desc.start_idx = rng.randrange(0, max(1, band_len - span * (2 if desc.handover else 1)))
    return desc
