"""Accumulator-level correlation of one tracked satellite signal, in floating point: the
physical truth of the closed-loop checks of the tracking loop.

It is written from the signal definition and imports nothing from acg_model. No sample is
simulated: an epoch's accumulator of a finger is the integral of the received signal times the
replica over the epoch, formed from the phase, frequency and code errors in closed form, plus
Gaussian noise of the power a carrier-to-noise density gives.

Signal. A satellite with Doppler f_d(t) = f_d0 + fdot t (Hz), carrier phase phi_0 (cycles) and
code phase c_0 (chips) at t = 0 is received, at the correlator's mixer input, as
    d(t) R(code phase c_r(t)) exp(j 2 pi s phi_r(t)),
    phi_r(t) = phi_0 + f_d0 t + fdot t^2 / 2,
    c_r(t)   = c_0 + chip_hz (t + (f_d0 t + fdot t^2 / 2) / carrier_hz),
with s = +1, or s = -1 for a spectrally inverted front end (the carrier offset seen at the
mixer is then -f_d while the code Doppler keeps its sign); d(t) = +-1 are the data bits, which
change only at bit edges (every bit_period chips of received code phase, from bit_edge0).

Replica. The correlator mixes with exp(-j 2 pi theta) (theta the replica carrier phase, cycles)
and wipes the code off at the replica code phase c; a finger at offset delta (chips) uses the
replica code phase c + delta, so the early finger (delta = +Dc/2) is ahead of the prompt. Over an
epoch of N samples from sample n0 the replica runs at constant NCO rates: theta(n0 + k) =
theta_0 + r k (cycles per sample), c(n0 + k) = c_rep0 + q k (chips per sample).

Accumulator. With the phase difference D(t) = s phi_r(t) - theta(t) (received minus replica: a
positive value is a leading received carrier) and the code error tau(t) = c_r(t) - c(t) (a
positive value: the replica is late), finger delta accumulates
    A * sum over the epoch of d(t) Rtri(tau(t) - delta) exp(j 2 pi D(t)),
with Rtri(x) = max(0, 1 - |x|) the triangular correlation peak of a BPSK code with an infinite
front-end bandwidth. The epoch is cut at bit edges and into pieces of at most piece_s seconds;
in a piece the phase difference is taken as linear (the exact sum of a linear phase is the
Dirichlet kernel) and the code error at the piece's middle.

Noise. Each accumulator component gets Gaussian noise of standard deviation sigma_1 sqrt(N)
(sigma_1 per sample), correlated between fingers as the code's autocorrelation of their offsets
(the early, prompt and late noise are the same noise sampled by shifted replicas). The signal
amplitude per sample is A = sigma_1 sqrt(2 C/N0 / fs), so that an epoch of T seconds has the
post-correlation signal-to-noise ratio |signal|^2 / (2 sigma^2) = C/N0 T of the textbook.
"""

from __future__ import annotations

import math

import numpy as np

L1_HZ = 1575.42e6
CA_CHIP_HZ = 1.023e6
CA_CODE_CHIPS = 1023
CA_BIT_CODES = 20


def dirichlet_mean(slope: float, n: int) -> complex:
    """Mean of exp(j 2 pi slope k) over k = 0 .. n-1, relative to its middle k = (n - 1) / 2:
    the real amplitude factor sin(pi slope n) / (n sin(pi slope))."""
    x = math.pi * slope
    if abs(math.sin(x)) < 1e-15:
        return 1.0
    return math.sin(x * n) / (n * math.sin(x))


def tri(x: float) -> float:
    """Triangular correlation peak of a BPSK spreading code."""
    return max(0.0, 1.0 - abs(x))


class TrackedSignal:
    """One satellite signal at the correlator, epoch by epoch against a replica.

    fs_hz: band sample rate; cn0_dbhz: carrier-to-noise density; doppler_hz, doppler_rate_hz_s:
    physical Doppler at t = 0 and its rate; carr_phase: phi_0 (cycles); code_phase: c_0 (chips);
    chip_hz, carrier_hz: nominal chip rate and carrier frequency; bits: data bits (+1 or -1 per
    bit, from bit_edge0 on; None for a dataless signal); bit_chips: chips per data bit;
    bit_edge0: received code phase (chips) of the first bit edge; inverted: spectrally inverted
    front end; sigma1: noise per sample and component (accumulator units); noise: False for a
    noise-free run; seed: noise generator seed.
    """

    def __init__(self, *, fs_hz, cn0_dbhz, doppler_hz, doppler_rate_hz_s=0.0, carr_phase=0.0,
                 code_phase=0.0, chip_hz=CA_CHIP_HZ, carrier_hz=L1_HZ, bits=None,
                 bit_chips=CA_CODE_CHIPS * CA_BIT_CODES, bit_edge0=0.0, inverted=False,
                 sigma1=100.0, noise=True, seed=1, piece_s=2.5e-4):
        self.fs = float(fs_hz)
        self.cn0 = 10.0 ** (cn0_dbhz / 10.0)
        self.fd0 = float(doppler_hz)
        self.fdot = float(doppler_rate_hz_s)
        self.phi0 = float(carr_phase)
        self.c0 = float(code_phase)
        self.chip_hz = float(chip_hz)
        self.carrier_hz = float(carrier_hz)
        self.bits = None if bits is None else np.asarray(bits, dtype=float)
        self.bit_chips = float(bit_chips)
        self.bit_edge0 = float(bit_edge0)
        self.sign = -1.0 if inverted else 1.0
        self.sigma1 = float(sigma1)
        self.noise = bool(noise)
        self.rng = np.random.default_rng(seed)
        self.piece_s = float(piece_s)
        self.amp = self.sigma1 * math.sqrt(2.0 * self.cn0 / self.fs)

    # ---- truth -----------------------------------------------------------------------------
    def doppler(self, t: float) -> float:
        """Physical Doppler at time t (Hz)."""
        return self.fd0 + self.fdot * t

    def carrier_offset(self, t: float) -> float:
        """Carrier frequency seen at the mixer at time t (Hz): the Doppler, negated when the
        front end inverts the spectrum."""
        return self.sign * self.doppler(t)

    def carrier_phase(self, t: float) -> float:
        """s phi_r(t), cycles."""
        return self.sign * (self.phi0 + self.fd0 * t + 0.5 * self.fdot * t * t)

    def code_phase(self, t: float) -> float:
        """c_r(t), chips (unwrapped)."""
        return self.c0 + self.chip_hz * (t + (self.fd0 * t + 0.5 * self.fdot * t * t)
                                         / self.carrier_hz)

    def chip_rate(self, t: float) -> float:
        """Received chip rate at time t (chips/s)."""
        return self.chip_hz * (1.0 + self.doppler(t) / self.carrier_hz)

    def bit_at(self, t: float) -> float:
        if self.bits is None:
            return 1.0
        k = math.floor((self.code_phase(t) - self.bit_edge0) / self.bit_chips)
        if k < 0:
            return float(self.bits[0])
        return float(self.bits[min(k, len(self.bits) - 1)])

    def bit_edge_times(self, t0: float, t1: float) -> list[float]:
        """Times of the bit edges in (t0, t1), found on the received code phase."""
        if self.bits is None:
            return []
        k0 = math.floor((self.code_phase(t0) - self.bit_edge0) / self.bit_chips) + 1
        out = []
        k = k0
        while True:
            target = self.bit_edge0 + k * self.bit_chips
            # Newton steps on c_r(t) = target from the nominal rate.
            t = t0 + (target - self.code_phase(t0)) / self.chip_rate(t0)
            for _ in range(3):
                t -= (self.code_phase(t) - target) / self.chip_rate(t)
            if t >= t1:
                return out
            if t > t0:
                out.append(t)
            k += 1

    # ---- one epoch -------------------------------------------------------------------------
    def correlate(self, n0: int, n: int, theta0: float, carr_rate: float, code0: float,
                  code_rate: float, offsets) -> np.ndarray:
        """Complex accumulators of the fingers at the given offsets (chips) for the epoch of n
        samples from sample n0, with the replica's carrier phase theta0 (cycles) and code phase
        code0 (chips) at n0 and its rates (cycles and chips per sample)."""
        offsets = np.asarray(offsets, dtype=float)
        t0 = n0 / self.fs
        t1 = (n0 + n) / self.fs
        cuts = [t0, *self.bit_edge_times(t0, t1), t1]
        acc = np.zeros(len(offsets), dtype=complex)
        for a, b in zip(cuts[:-1], cuts[1:]):
            k_a = round((a - t0) * self.fs)
            k_b = round((b - t0) * self.fs)
            if k_b <= k_a:
                continue
            pieces = max(1, math.ceil((k_b - k_a) / (self.piece_s * self.fs)))
            bounds = np.linspace(k_a, k_b, pieces + 1).round().astype(int)
            for p0, p1 in zip(bounds[:-1], bounds[1:]):
                m = p1 - p0
                if m <= 0:
                    continue
                k_mid = p0 + (m - 1) / 2.0
                t_mid = t0 + k_mid / self.fs
                diff = self.carrier_phase(t_mid) - (theta0 + carr_rate * k_mid)
                slope = self.carrier_offset(t_mid) / self.fs - carr_rate
                tau = self.code_phase(t_mid) - (code0 + code_rate * k_mid)
                d = self.bit_at(t_mid)
                gain = np.array([tri(tau - off) for off in offsets])
                acc += (self.amp * m * d * dirichlet_mean(slope, m)
                        * np.exp(2j * math.pi * diff)) * gain
        if self.noise:
            acc += self.sigma1 * math.sqrt(n) * self._finger_noise(offsets)
        return acc

    def _finger_noise(self, offsets: np.ndarray) -> np.ndarray:
        cov = np.array([[tri(a - b) for b in offsets] for a in offsets])
        cov += 1e-9 * np.eye(len(offsets))
        chol = np.linalg.cholesky(cov)
        w = self.rng.standard_normal(len(offsets)) + 1j * self.rng.standard_normal(len(offsets))
        return chol @ w

    def snr_epoch(self, t_s: float) -> float:
        """Post-correlation SNR C/N0 T of an epoch of t_s seconds (linear)."""
        return self.cn0 * t_s


def random_bits(count: int, seed: int) -> np.ndarray:
    """count random data bits +-1."""
    rng = np.random.default_rng(seed)
    return np.where(rng.random(count) < 0.5, -1.0, 1.0)
