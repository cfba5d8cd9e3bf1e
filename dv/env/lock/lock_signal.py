"""Accumulator-level stimulus of the lock unit: the finger accumulators of one channel's epochs
computed in NumPy from a signal model, with the truth the checks need (the signal's C/N0, the
data bits and their boundary, the carrier phase and frequency error).

Signal model (the tracking-loop thesis, "Correlation and integration": the prompt, early and
late sums of a 1 ms integration). Epoch k lasts T = periods x 1 ms (one code period of GPS L1
C/A each). Finger f sits x_f chips from the prompt; tau is the code error (received minus
replica, chips). Its accumulator, I + jQ, is

    acc_f(k) = A d(k) R(tau + x_f) sinc(df_k T) exp(j phi_k) + n_f(k)

  A        signal amplitude: A^2 / (2 sigma^2) = C/N0 T, so that the prompt's ratio of signal
           power to noise power (both components) in one epoch is C/N0 T, the definition
           behind the narrowband-wideband power ratio of the thesis, "Code lock detector"
  d(k)     the data bit of the epoch as +1 / -1 (bit 0 = +1); a bit lasts bit_epochs epochs and
           the first bit boundary is at the start of epoch bit_offset (0 <= bit_offset <
           bit_epochs): epoch k carries bit floor((k - bit_offset) / bit_epochs) + 1
  R(x)     the code correlation triangle max(0, 1 - |x|)
  df_k     carrier frequency error in the epoch (received minus replica, Hz): freq_hz +
           rate_hz_s t_k; the integration over the epoch keeps sinc(df T) = sin(pi df T) /
           (pi df T) of the amplitude and turns the phasor to its value at mid-epoch
  phi_k    carrier phase error at mid-epoch t_k = (k + 1/2) T: phase0 (cycles) + the integral
           of df, plus a random walk of jitter_cycles per epoch, times 2 pi
  n_f(k)   complex Gaussian noise, sigma per component, white over epochs; between fingers x
           and y correlated with coefficient R(x - y) (an unfiltered code)

Values are rounded to integers and kept within the 32-bit accumulator. Noise alone is
cn0_dbhz = None. Nothing here is part of the bit-exact path.
"""

from __future__ import annotations

import dataclasses
import math

import numpy as np

ACC_MAX = (1 << 31) - 1
ACC_MIN = -(1 << 31)
MASK32 = (1 << 32) - 1
EPOCH_S = 1.0e-3        # one code period of GPS L1 C/A
CHIP_HZ = 1.023e6


@dataclasses.dataclass
class LockSignal:
    """One channel's signal at the accumulator level.

    sigma: noise standard deviation of each accumulator component (accumulator units; the
    lane's gain times the square root of the samples per epoch times the sample noise);
    offsets: code offset of each finger from the prompt in chips (None: not correlated, noise
    only); bits: the data bits (0/1) or None for random bits, or "pilot" for none at all.
    """

    n_epochs: int
    cn0_dbhz: float | None = 40.0
    sigma: float = 4000.0
    seed: int = 1
    periods: int = 1
    bit_epochs: int = 20
    bit_offset: int = 0
    bits: object = None
    phase0: float = 0.0
    freq_hz: float = 0.0
    rate_hz_s: float = 0.0
    jitter_cycles: float = 0.0
    tau: float = 0.0
    offsets: tuple = (-0.5, 0.0, 0.5, None)
    fs_hz: float = 4.092e6

    def __post_init__(self):
        if not 0 <= self.bit_offset < self.bit_epochs:
            raise ValueError("bit_offset outside 0 .. bit_epochs - 1")
        self.T = self.periods * EPOCH_S
        self.rng = np.random.default_rng(self.seed)
        n = self.n_epochs
        if isinstance(self.bits, str) and self.bits == "pilot":
            self.bit_values = np.zeros(n // self.bit_epochs + 2, dtype=np.uint8)
        elif self.bits is None:
            self.bit_values = self.rng.integers(0, 2, n // self.bit_epochs + 2).astype(np.uint8)
        else:
            self.bit_values = np.asarray(self.bits, dtype=np.uint8)
            if len(self.bit_values) < n // self.bit_epochs + 2:
                raise ValueError("fewer bits than the epochs need")
        k = np.arange(n)
        self.bit_index = (k - self.bit_offset) // self.bit_epochs + 1
        self.data = 1.0 - 2.0 * self.bit_values[self.bit_index]
        t_mid = (k + 0.5) * self.T
        self.freq_err = self.freq_hz + self.rate_hz_s * t_mid
        walk = np.cumsum(self.rng.standard_normal(n)) * self.jitter_cycles
        self.phase_err = self.phase0 + self.freq_hz * t_mid + 0.5 * self.rate_hz_s * t_mid ** 2 \
            + walk
        self.amp = 0.0 if self.cn0_dbhz is None else \
            self.sigma * math.sqrt(2.0 * 10.0 ** (self.cn0_dbhz / 10.0) * self.T)
        self.acc_i, self.acc_q = self._accumulators()

    # ---- accumulators ----------------------------------------------------------------------
    def _accumulators(self):
        n, nf = self.n_epochs, len(self.offsets)
        corr = np.eye(nf)
        for a, xa in enumerate(self.offsets):
            for b, xb in enumerate(self.offsets):
                if a != b and xa is not None and xb is not None:
                    corr[a, b] = max(0.0, 1.0 - abs(xa - xb))
        chol = np.linalg.cholesky(corr + 1e-12 * np.eye(nf))
        noise_i = self.rng.standard_normal((n, nf)) @ chol.T * self.sigma
        noise_q = self.rng.standard_normal((n, nf)) @ chol.T * self.sigma
        gain = np.array([0.0 if x is None else max(0.0, 1.0 - abs(self.tau + x))
                         for x in self.offsets])
        phasor = self.amp * self.data * np.sinc(self.freq_err * self.T) \
            * np.exp(2j * np.pi * self.phase_err)
        sig = phasor[:, None] * gain[None, :]
        acc_i = np.clip(np.rint(sig.real + noise_i), ACC_MIN, ACC_MAX).astype(np.int64)
        acc_q = np.clip(np.rint(sig.imag + noise_q), ACC_MIN, ACC_MAX).astype(np.int64)
        return acc_i, acc_q

    def prompt(self, finger: int | None = None):
        """(I, Q) of the prompt finger (offset 0 unless finger is given) as float arrays."""
        f = self.offsets.index(0.0) if finger is None else finger
        return self.acc_i[:, f].astype(float), self.acc_q[:, f].astype(float)

    # ---- truth -----------------------------------------------------------------------------
    def is_bit_start(self, k: int) -> bool:
        """A data bit starts at the start of epoch k."""
        return (k - self.bit_offset) % self.bit_epochs == 0

    def symbols(self):
        """[(last epoch, bit)] of every whole bit inside the epochs: the bit that ends at the
        end of that epoch."""
        out = []
        for start in range(self.bit_offset, self.n_epochs - self.bit_epochs + 1,
                           self.bit_epochs):
            out.append((start + self.bit_epochs - 1, int(self.bit_values[self.bit_index[start]])))
        return out

    def true_cn0(self) -> float | None:
        return self.cn0_dbhz

    # ---- epoch_out_t dicts -----------------------------------------------------------------
    def epochs(self, chan: int, *, gen: int = 0, band: int = 0, first_idx: int = 0,
               last_idx: int | None = None, idx_base: int = 0, start_sample: int = 1 << 20,
               carr_hz: float = 1500.0, flags0: int = 0):
        """The epochs first_idx .. last_idx - 1 (default: to the end) as epoch_out_t fields
        (flags packed): sample indices of a channel that reads fs_hz samples per second, NCO
        words of a carrier Doppler carr_hz, epoch index idx_base + k - first_idx (the first
        epoch gets flags0, for example partial)."""
        n_samp = int(round(self.fs_hz * self.T))
        code_rate = int(round(CHIP_HZ * (1 + carr_hz / 1.57542e9) / self.fs_hz * 2 ** 32))
        carr_rate = int(round(carr_hz / self.fs_hz * 2 ** 32)) & MASK32
        nf = len(self.offsets)
        out = []
        for k in range(first_idx, self.n_epochs if last_idx is None else last_idx):
            idx = idx_base + k - first_idx
            theta = carr_hz * (idx + 1) * self.T
            out.append({
                "chan": chan, "band": band, "gen": gen & 0xF, "epoch_idx": idx & MASK32,
                "start_idx": start_sample + idx * n_samp,
                "end_idx": start_sample + (idx + 1) * n_samp,
                "flags": flags0 if k == first_idx else 0,
                "code_chip": 0, "code_frac": 0,
                "carr_phase": int((theta % 1.0) * 2 ** 32) & MASK32,
                "carr_cycles": int(math.floor(theta)) & MASK32,
                "code_rate": code_rate, "carr_rate": carr_rate,
                "acc_i": [int(self.acc_i[k, f]) for f in range(nf)],
                "acc_q": [int(self.acc_q[k, f]) for f in range(nf)],
            })
        return out


def fingers_for(num_fingers: int, early_late=(0, 1, 2)) -> tuple:
    """Finger offsets of a channel with num_fingers fingers: early, prompt and late at the
    finger indices early_late (half a chip each side), the others not correlated."""
    offsets = [None] * num_fingers
    fe, fp, fl = early_late
    offsets[fe], offsets[fp], offsets[fl] = -0.5, 0.0, 0.5
    return tuple(offsets)
