"""Floating-point acquisition search over band samples, the independent reference of the
group-correlator acquisition: circular (FFT) correlation per coherent interval and per Doppler
bin with exact complex exponentials, the exact magnitude of every coherent value, and the
non-coherent sum of the magnitudes over the intervals.

It is written from the signal definition, not from the fixed-point specification of the unit,
and imports nothing from acg_model.

Signal convention. A signal of code c (chips 0/1, 1 meaning -1), Doppler f and code phase
theta at band sample n0 is, at band sample n0 + k,
    c(theta + k R) * exp(j 2 pi f k / fs)        (R = chip rate / fs, chips per band sample)
with the BOC(1,1) sign flipped in the second half of every chip when asked for.

Search. The band samples from n0 are mixed with exp(-j 2 pi f k / fs) for every Doppler
frequency f of the caller, optionally summed in groups of `presum` consecutive samples (the
correlator samples x[i]; the sum of a group is its value, and the code phase of the group is
the one of its first band sample), and correlated with the replica in each coherent interval q
of L correlator samples:
    corr_q(h) = sum_{i=0}^{L-1} x[q L + i] * r(phase0 + (q L + i + h) step)
with step = R presum chips per correlator sample and r(p) = +-1 the code value at phase p.
Hypothesis h therefore says that the code phase at band sample n0 is phase0 + h step (mod the
code length). The correlation is a linear one, computed as a circular correlation of an FFT
length that holds L + H - 1 replica values, so that every hypothesis sees the same L samples;
the search reads band samples n0 .. n0 + presum L n_noncoh - 1 only.
The non-coherent value of (code, bin, h) is the sum over q of |corr_q(h)|.

Detection statistic: the largest non-coherent value over all codes, bins and hypotheses,
divided by their mean (the floor).

Codes: gps_ca_code() generates the GPS L1 C/A codes from the G1 and G2 registers and the G2
phase selectors of Navstar GPS Space Segment/Navigation User Segment Interfaces (IS-GPS-200),
code phase assignments table; other codes (GPS L5, Galileo E1 and E5a) are given by the caller
as chip arrays.
"""

from __future__ import annotations

import dataclasses
import math

import numpy as np

# G2 phase selectors of PRN 1..32 (IS-GPS-200, code phase assignments table).
_CA_SELECTORS = (
    (2, 6), (3, 7), (4, 8), (5, 9), (1, 9), (2, 10), (1, 8), (2, 9), (3, 10), (2, 3), (3, 4),
    (5, 6), (6, 7), (7, 8), (8, 9), (9, 10), (1, 4), (2, 5), (3, 6), (4, 7), (5, 8), (6, 9),
    (1, 3), (4, 6), (5, 7), (6, 8), (7, 9), (8, 10), (1, 6), (2, 7), (3, 8), (4, 9))
_G1_FEEDBACK = (3, 10)                      # G1 = 1 + x^3 + x^10
_G2_FEEDBACK = (2, 3, 6, 8, 9, 10)          # G2 = 1 + x^2 + x^3 + x^6 + x^8 + x^9 + x^10


def gps_ca_code(prn: int) -> np.ndarray:
    """The 1,023 chips (0/1) of GPS L1 C/A PRN 1..32, chip 0 first.

    Both registers start with every stage at 1 and shift towards stage 10; the chip is G1's
    stage 10 XOR the two selected G2 stages.
    """
    if not 1 <= prn <= len(_CA_SELECTORS):
        raise ValueError(f"C/A PRN {prn} outside 1..{len(_CA_SELECTORS)}")
    s1, s2 = _CA_SELECTORS[prn - 1]
    g1 = [1] * 10
    g2 = [1] * 10
    out = np.zeros(1023, dtype=np.uint8)
    for k in range(1023):
        out[k] = g1[9] ^ g2[s1 - 1] ^ g2[s2 - 1]
        f1 = 0
        for stage in _G1_FEEDBACK:
            f1 ^= g1[stage - 1]
        f2 = 0
        for stage in _G2_FEEDBACK:
            f2 ^= g2[stage - 1]
        g1 = [f1] + g1[:9]
        g2 = [f2] + g2[:9]
    return out


def replica(code, phase0: float, step: float, n: int, boc: bool = False) -> np.ndarray:
    """+-1.0 values of the code at phases phase0 + k step (chips), k = 0 .. n-1."""
    chips = np.asarray(code, dtype=np.int64) & 1
    phase = phase0 + step * np.arange(n, dtype=np.float64)
    whole = np.floor(phase)
    bit = chips[np.mod(whole.astype(np.int64), len(chips))]
    if boc:
        bit = bit ^ (phase - whole >= 0.5).astype(np.int64)
    return 1.0 - 2.0 * bit


def hypothesis_distance(phase_a: float, phase_b: float, code_len: float) -> float:
    """Circular distance in chips between two code phases of a code of code_len chips."""
    d = math.fmod(phase_a - phase_b, code_len)
    if d < 0:
        d += code_len
    return min(d, code_len - d)


@dataclasses.dataclass
class FloatSearchResult:
    """Non-coherent map ncs[g, b, h] and what its hypotheses mean."""

    ncs: np.ndarray                 # [codes, bins, hypotheses]: sum of exact magnitudes
    doppler_hz: np.ndarray          # frequency of each bin
    phase0: float                   # code phase at n0 of hypothesis 0 (chips)
    step: float                     # chips per hypothesis
    code_lens: tuple                # chips per period of each code
    coherent: np.ndarray | None     # [intervals, codes, bins, hypotheses] complex, if kept

    def code_phase(self, hyp: int, code: int = 0) -> float:
        """Code phase at band sample n0 (chips, 0 .. code length) of hypothesis hyp."""
        return math.fmod(self.phase0 + hyp * self.step, self.code_lens[code]) % \
            self.code_lens[code]

    def floor(self) -> float:
        """Mean of the map over every code, bin and hypothesis."""
        return float(np.mean(self.ncs))

    def best(self) -> dict:
        """The largest value: code, bin, hypothesis, code phase at n0, Doppler, value, and the
        ratio to the floor."""
        g, b, h = np.unravel_index(int(np.argmax(self.ncs)), self.ncs.shape)
        value = float(self.ncs[g, b, h])
        return {"code": int(g), "bin": int(b), "hyp": int(h),
                "code_phase": self.code_phase(int(h), int(g)),
                "doppler_hz": float(self.doppler_hz[b]), "value": value,
                "ratio": value / self.floor()}

    def ratio(self) -> float:
        return self.best()["ratio"]


def _next_pow2(n: int) -> int:
    return 1 << max(0, (n - 1).bit_length())


def search(samples, fs_hz: float, codes, chip_rate_hz: float, doppler_hz, coh_samples: int,
           n_noncoh: int, start: int = 0, presum: int = 1, boc=False, phase0: float = 0.0,
           n_hyp: int | None = None, keep_coherent: bool = False) -> FloatSearchResult:
    """Search the band samples from index `start` (band sample n0).

    samples       complex band samples (any scale); indices from 0
    codes         one chip array, or a list of them (searched with the same phases)
    chip_rate_hz  replica chip rate; fs_hz the band sample rate
    doppler_hz    bin frequencies (carrier offset, IF included), Hz
    coh_samples   correlator samples per coherent interval (L); n_noncoh intervals
    presum        band samples per correlator sample
    boc           BOC(1,1) replica (a flag, or one per code)
    phase0, n_hyp hypothesis h is code phase phase0 + h step at n0; n_hyp defaults to one code
                  period of the longest code
    keep_coherent keep every interval's complex correlations in the result
    """
    if isinstance(codes, np.ndarray) and codes.ndim == 1:
        codes = [codes]
    codes = [np.asarray(c, dtype=np.uint8) & 1 for c in codes]
    bocs = list(boc) if isinstance(boc, (list, tuple)) else [bool(boc)] * len(codes)
    if len(bocs) != len(codes):
        raise ValueError("one BOC flag per code")
    if presum < 1 or coh_samples < 1 or n_noncoh < 1:
        raise ValueError("presum, coh_samples and n_noncoh must be positive")
    step = chip_rate_hz * presum / fs_hz
    if n_hyp is None:
        n_hyp = int(math.ceil(max(len(c) for c in codes) / step))
    freqs = np.atleast_1d(np.asarray(doppler_hz, dtype=np.float64))
    n_corr = coh_samples * n_noncoh
    n_band = n_corr * presum
    s = np.asarray(samples)[start:start + n_band].astype(np.complex128)
    if len(s) < n_band:
        raise ValueError(f"the search needs {n_band} samples from {start}, "
                         f"{len(s)} are given")
    # Mixing with exact complex exponentials, the phase referred to n0, then the pre-sums.
    k = np.arange(n_band, dtype=np.float64)
    mixed = s[None, :] * np.exp(-2j * np.pi * freqs[:, None] * k[None, :] / fs_hz)
    x = mixed.reshape(len(freqs), n_corr, presum).sum(axis=2)
    n_fft = _next_pow2(coh_samples + n_hyp - 1)
    ncs = np.zeros((len(codes), len(freqs), n_hyp))
    coh = np.zeros((n_noncoh, len(codes), len(freqs), n_hyp), dtype=np.complex128) \
        if keep_coherent else None
    for q in range(n_noncoh):
        seg = x[:, q * coh_samples:(q + 1) * coh_samples]
        # sum_i x[i] r[i + h] = IFFT(conj(FFT(conj x)) FFT(r)) at h.
        xf = np.conj(np.fft.fft(np.conj(seg), n_fft, axis=1))
        for g, code in enumerate(codes):
            r = replica(code, phase0 + q * coh_samples * step, step, coh_samples + n_hyp - 1,
                        bocs[g])
            corr = np.fft.ifft(xf * np.fft.fft(r, n_fft)[None, :], axis=1)[:, :n_hyp]
            ncs[g] += np.abs(corr)
            if coh is not None:
                coh[q, g] = corr
    return FloatSearchResult(ncs=ncs, doppler_hz=freqs, phase0=float(phase0), step=step,
                             code_lens=tuple(len(c) for c in codes), coherent=coh)
