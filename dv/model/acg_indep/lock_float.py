"""Floating-point lock detectors, C/N0, bit synchronization and symbols: the independent
reference of the lock unit. Written from the formulas of the tracking-loop thesis (*Analysis and
implementation of a Doppler-effect mitigation algorithm for GPS receivers on an FPGA using the
LEON soft processor*, sections 3.7.1 to 3.9) and the textbook forms they come from, not from the
fixed-point specification of the unit; it imports nothing from acg_model.

Inputs are the prompt sums I_k, Q_k of consecutive epochs of T seconds (float arrays).

Phase lock (thesis, "Phase lock detector"): |I| and |Q| through first-order low-pass filters of
gain k1, F <- F + k1 (|x| - F), both starting at 0; A = k2 F_I, B = F_Q. The optimistic
indicator is set at once when A > B and cleared after more than lo consecutive epochs with
A <= B; the pessimistic indicator is set after more than lp consecutive epochs with A > B and
cleared at once when A <= B. The thesis's typical values: k1 = 0.0247, k2 = 0.666, lp = 50
(the pessimistic detector decides slowly and changes fast), lo = 240 (the optimistic one decides
fast and changes slowly).

C/N0 (thesis, "Code lock detector", eqs. 3.7 to 3.10; the narrowband-wideband power ratio):
over blocks of M epochs, WBP = sum(I^2 + Q^2), NBP = (sum I)^2 + (sum Q)^2, NP = NBP / WBP;
mu = the mean of NP over the blocks; C/N0 = 10 log10((mu - 1) / (M - mu) / T) dB-Hz. With
A^2 / (2 sigma^2) = C/N0 T per epoch, E[NBP] / E[WBP] = (M C/N0 T + 1) / (C/N0 T + 1), which the
formula inverts. The blocks are aligned to the data-bit boundary when one is given (a bit edge
inside a block lowers NBP).

Bit synchronization (thesis, "Detection of the data-bit transitions", energy search, eqs. 3.12
to 3.16): for each candidate offset n = 0 .. L - 1 (L epochs per bit), the energy of the L-epoch
coherent sums that start at epochs n + j L, E_n = sum_j (S_I^2 + S_Q^2); the boundary is the
offset of the largest E_n.

Symbols (thesis, "Demodulation of the signal"): I summed over each bit; a sum >= 0 is bit 0, a
negative sum bit 1.

Residual frequency: the frequency f maximizing sum_j |sum_{k in window j} P_k exp(-j 2 pi f k T)|^2
over windows of L epochs (a bank of coherent integrations, data-bit edges costing at most part of
a window's energy), searched over (-1 / (2 T), 1 / (2 T)]. A false frequency lock shows as a
residual frequency far from 0 while the phase lock indicators hold.
"""

from __future__ import annotations

import dataclasses
import math

import numpy as np

K1 = 0.0247
K2 = 0.666
LP = 50
LO = 240
M_BLOCK = 20


@dataclasses.dataclass
class PhaseLockTrace:
    opt: np.ndarray        # optimistic indicator after each epoch
    pess: np.ndarray       # pessimistic indicator after each epoch
    a: np.ndarray          # k2 F_I after each epoch
    b: np.ndarray          # F_Q after each epoch


def phase_lock(i, q, k1=K1, k2=K2, lo=LO, lp=LP) -> PhaseLockTrace:
    """The optimistic and pessimistic phase lock indicators after each epoch."""
    i = np.abs(np.asarray(i, dtype=float))
    q = np.abs(np.asarray(q, dtype=float))
    n = len(i)
    opt = np.zeros(n, dtype=bool)
    pess = np.zeros(n, dtype=bool)
    a_out = np.zeros(n)
    b_out = np.zeros(n)
    fi = fq = 0.0
    opt_state = pess_state = False
    c_opt = c_pess = 0
    for k in range(n):
        fi += k1 * (i[k] - fi)
        fq += k1 * (q[k] - fq)
        a, b = k2 * fi, fq
        if a > b:
            c_opt = 0
            opt_state = True
            c_pess += 1
            if c_pess > lp:
                pess_state = True
        else:
            c_pess = 0
            pess_state = False
            c_opt += 1
            if c_opt > lo:
                opt_state = False
        opt[k], pess[k], a_out[k], b_out[k] = opt_state, pess_state, a, b
    return PhaseLockTrace(opt, pess, a_out, b_out)


def narrow_wide_ratios(i, q, m=M_BLOCK, start=0) -> np.ndarray:
    """NP = NBP / WBP of every whole block of m epochs from epoch start."""
    i = np.asarray(i, dtype=float)[start:]
    q = np.asarray(q, dtype=float)[start:]
    nb = len(i) // m
    if nb == 0:
        return np.zeros(0)
    bi = i[:nb * m].reshape(nb, m)
    bq = q[:nb * m].reshape(nb, m)
    wbp = (bi ** 2 + bq ** 2).sum(axis=1)
    nbp = bi.sum(axis=1) ** 2 + bq.sum(axis=1) ** 2
    return np.where(wbp > 0, nbp / np.where(wbp > 0, wbp, 1.0), 0.0)


def cn0_from_mu(mu: float, m=M_BLOCK, t=1.0e-3) -> float:
    """C/N0 (dB-Hz) of a mean power ratio mu; -inf where mu <= 1, +inf where mu >= m."""
    if mu <= 1.0:
        return -math.inf
    if mu >= m:
        return math.inf
    return 10.0 * math.log10((mu - 1.0) / (m - mu) / t)


def cn0_nwpr(i, q, m=M_BLOCK, t=1.0e-3, start=0) -> float:
    """C/N0 in dB-Hz of the prompt sums, blocks of m epochs of t seconds from epoch start."""
    ratios = narrow_wide_ratios(i, q, m, start)
    if len(ratios) == 0:
        raise ValueError("no whole block of epochs")
    return cn0_from_mu(float(ratios.mean()), m, t)


def bit_energies(i, q, bit_epochs=20) -> np.ndarray:
    """E_n of each offset n = 0 .. bit_epochs - 1 over the epochs given (whole windows only)."""
    i = np.asarray(i, dtype=float)
    q = np.asarray(q, dtype=float)
    out = np.zeros(bit_epochs)
    for n in range(bit_epochs):
        nb = (len(i) - n) // bit_epochs
        if nb <= 0:
            continue
        si = i[n:n + nb * bit_epochs].reshape(nb, bit_epochs).sum(axis=1)
        sq = q[n:n + nb * bit_epochs].reshape(nb, bit_epochs).sum(axis=1)
        out[n] = float((si ** 2 + sq ** 2).sum())
    return out


def bit_sync(i, q, bit_epochs=20) -> int:
    """The bit boundary found by the energy search: a bit starts at epochs n + j bit_epochs."""
    return int(np.argmax(bit_energies(i, q, bit_epochs)))


def symbols(i, offset, bit_epochs=20, first=0):
    """[(last epoch, bit, sum)] of every whole bit starting at offset + j bit_epochs, from epoch
    first on; bit 0 for a sum >= 0 and 1 for a negative sum."""
    i = np.asarray(i, dtype=float)
    out = []
    start = offset
    while start < first:
        start += bit_epochs
    while start + bit_epochs <= len(i):
        s = float(i[start:start + bit_epochs].sum())
        out.append((start + bit_epochs - 1, 0 if s >= 0 else 1, s))
        start += bit_epochs
    return out


def residual_frequency(i, q, t=1.0e-3, window=20, step_hz=1.0) -> float:
    """The residual carrier frequency (Hz) of the prompt phasor: the f of largest summed
    energy of window-epoch coherent sums after a rotation by exp(-j 2 pi f k t)."""
    p = np.asarray(i, dtype=float) + 1j * np.asarray(q, dtype=float)
    nb = len(p) // window
    if nb == 0:
        raise ValueError("no whole window")
    p = p[:nb * window]
    half = 0.5 / t
    freqs = np.arange(-half + step_hz, half + step_hz / 2, step_hz)
    k = np.arange(window)
    best_f, best_e = 0.0, -1.0
    blocks = p.reshape(nb, window)
    for chunk in np.array_split(freqs, max(1, len(freqs) // 200)):
        rot = np.exp(-2j * np.pi * np.outer(chunk, k) * t)        # (F, window)
        sums = blocks @ rot.T                                     # (nb, F)
        # The phase of window j also advances by f j window t: it does not change |sum|.
        energy = (np.abs(sums) ** 2).sum(axis=0)
        arg = int(np.argmax(energy))
        if energy[arg] > best_e:
            best_e, best_f = float(energy[arg]), float(chunk[arg])
    return best_f


def bit_errors(decided, transmitted) -> int:
    """Number of positions where two bit sequences differ."""
    a = np.asarray(decided, dtype=int)
    b = np.asarray(transmitted, dtype=int)
    if len(a) != len(b):
        raise ValueError("sequences of different lengths")
    return int((a != b).sum())


def ber_bound_bpsk(cn0_dbhz: float, bit_s: float) -> float:
    """Bit error probability of coherent BPSK, Q(sqrt(2 Eb / N0)), Eb / N0 = C/N0 Tb."""
    ebn0 = 10.0 ** (cn0_dbhz / 10.0) * bit_s
    return 0.5 * math.erfc(math.sqrt(ebn0))
