"""Prompt power of a tracked signal in floating point, mixed per sample and mixed once per
pre-integration window: the reference of the lane's pre-integration loss.

It is written from the correlator thesis's rearranged correlator (*Design and silicon area
optimization of time-domain GNSS receiver baseband architectures*, section 4.2.3,
"Time-Multiplexed Correlator Architectures", and its figure 13: code wipe-off first, the
de-spread signal decimated, then the carrier mixed at the lower rate) and imports nothing from
acg_model.

Per epoch of band samples s(n), n0 <= n < n1, with the prompt replica p(n) = +-1 and the
replica carrier phase theta(n) (cycles):
  per sample   A = sum_n p(n) s(n) exp(-j 2 pi theta(n)), the traditional correlator
               of the thesis's figure 12 with an ideal carrier (no table, no decimation);
  per window   A_w = sum_w exp(-j 2 pi theta(c_w)) sum_{n in w} p(n) s(n), windows of N
               samples from the epoch start (the last one cut by the epoch end), c_w the centre
               n_w + (M_w - 1) / 2 of a window of M_w samples, theta at the centre exact (no
               table): the decimation's loss alone.
The power is |A|^2 summed over the epochs. For a signal whose carrier the replica follows
exactly, a window of N samples keeps the fraction |sin(pi N x) / (N sin(pi x))| of the
amplitude, x the carrier rate in cycles per sample (theory_loss_db).
"""

from __future__ import annotations

import math

import numpy as np


def theory_loss_db(x: float, n: int) -> float:
    """Loss in dB of a window of n samples on a residual carrier of x cycles per sample."""
    if x == 0:
        return 0.0
    amp = math.sin(math.pi * n * x) / (n * math.sin(math.pi * x))
    return -20.0 * math.log10(abs(amp))


def carrier_phase(phase0: int, rate: int, n: np.ndarray) -> np.ndarray:
    """theta(n) in cycles of an NCO started at phase0 (32-bit) with a signed rate (cycles x
    2^32 per sample), modulo one cycle, exact for these integers."""
    ticks = (int(phase0) + np.asarray(n, dtype=np.int64) * int(rate)) % (1 << 32)
    return ticks.astype(np.float64) / 2.0 ** 32


def prompt_amplitudes(samples: np.ndarray, replica: np.ndarray, epochs, phase0: int, rate: int,
                      window: int | None = None) -> np.ndarray:
    """Complex prompt sum of every epoch (list of (n0, n1) relative to the arrays' origin).

    samples: complex band samples; replica: +-1 prompt values on the same indices; phase0 the
    replica carrier phase (32-bit) at index 0; rate the signed 32-bit carrier rate. window None
    mixes every sample, else once per window of that many samples at the window's centre."""
    out = []
    for n0, n1 in epochs:
        idx = np.arange(n0, n1)
        despread = replica[n0:n1] * samples[n0:n1]
        if window is None:
            theta = carrier_phase(phase0, rate, idx)
            out.append(np.sum(despread * np.exp(-2j * np.pi * theta)))
            continue
        total = 0j
        for w0 in range(n0, n1, window):
            w1 = min(w0 + window, n1)
            centre = (w0 + w1 - 1) / 2.0
            # theta at the centre: the phase at w0 plus the rate times half the span, exact.
            theta = (carrier_phase(phase0, rate, np.array([w0]))[0]
                     + (centre - w0) * rate / 2.0 ** 32)
            total += np.sum(despread[w0 - n0:w1 - n0]) * np.exp(-2j * np.pi * theta)
        out.append(total)
    return np.array(out)


def power(amplitudes) -> float:
    return float(np.sum(np.abs(np.asarray(amplitudes)) ** 2))


def loss_db(reference_power: float, measured_power: float) -> float:
    """10 log10 of the reference power over the measured one (positive: a loss)."""
    return 10.0 * math.log10(reference_power / measured_power)
