"""The independent floating-point lock reference (acg_indep.lock_float) and the accumulator-level
signal model (dv/env/lock/lock_signal.py) against the signal's own truth:

* the signal model: prompt amplitude and noise variance as defined (A^2 / (2 sigma^2) = C/N0 T),
  finger noise correlated by the triangle, data bits and their boundary;
* C/N0 after one second within 1 dB of the true C/N0 at 30, 35, 40 and 45 dB-Hz on ten
  signals each (any bit offset and carrier phase), within 2 dB at 25 dB-Hz;
* bit synchronization at each of the 20 offsets at 35 dB-Hz from half a second of epochs, and
  the symbols equal to the transmitted bits;
* the phase lock indicators: set on a locked signal (pessimistic only after lp epochs), never
  on noise alone nor with a phase error of 45 degrees;
* the residual frequency of a false frequency lock and of a small offset.
"""

import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from acg_indep import lock_float as lf  # noqa: E402
from env.lock.lock_signal import LockSignal  # noqa: E402


def test_signal_definition():
    s = LockSignal(20000, cn0_dbhz=40.0, sigma=1000.0, seed=7, bits="pilot", phase0=0.0,
                   offsets=(-0.5, 0.0, 0.5, None))
    i, q = s.prompt()
    amp = 1000.0 * np.sqrt(2 * 10 ** 4.0 * 1e-3)
    assert abs(i.mean() - amp) < 4 * 1000.0 / np.sqrt(20000)
    assert abs(q.mean()) < 4 * 1000.0 / np.sqrt(20000)
    assert abs(np.var(q) / 1e6 - 1.0) < 0.05
    assert abs(np.var(i) / 1e6 - 1.0) < 0.05
    early = s.acc_q[:, 0].astype(float)
    late = s.acc_q[:, 2].astype(float)
    other = s.acc_q[:, 3].astype(float)
    assert abs(np.corrcoef(early, q)[0, 1] - 0.5) < 0.03
    assert abs(np.corrcoef(early, late)[0, 1] - 0.0) < 0.03
    assert abs(np.corrcoef(other, q)[0, 1]) < 0.03
    assert abs(s.acc_i[:, 0].mean() - amp / 2) < 4 * 1000.0 / np.sqrt(20000)


def test_signal_bits_and_boundary():
    s = LockSignal(400, cn0_dbhz=60.0, sigma=10.0, seed=2, bit_offset=7)
    i, _ = s.prompt()
    for k in range(1, 400):
        if not s.is_bit_start(k):
            assert np.sign(i[k]) == np.sign(i[k - 1])
    for last, bit in s.symbols():
        assert (last + 1 - 7) % 20 == 0
        assert np.sign(i[last]) == (1 if bit == 0 else -1)
    assert s.symbols()[0][0] == 26


@pytest.mark.parametrize("cn0", [30.0, 35.0, 40.0, 45.0])
def test_cn0_within_1db(cn0):
    for seed in range(10):
        s = LockSignal(1000, cn0_dbhz=cn0, seed=100 + seed, bit_offset=(3 * seed) % 20,
                       phase0=0.1 * seed)
        i, q = s.prompt()
        est = lf.cn0_nwpr(i, q, start=lf.bit_sync(i, q))
        assert abs(est - cn0) <= 1.0, f"seed {seed}: {est:.2f} dB-Hz for {cn0}"


def test_cn0_25dbhz_within_2db():
    errs = []
    for seed in range(10):
        s = LockSignal(1000, cn0_dbhz=25.0, seed=200 + seed, bit_offset=seed)
        i, q = s.prompt()
        errs.append(lf.cn0_nwpr(i, q, start=s.bit_offset) - 25.0)
    assert max(abs(e) for e in errs) <= 2.0, errs


def test_cn0_formula_inverts_expectation():
    for cn0 in (25.0, 35.0, 45.0):
        r = 10 ** (cn0 / 10) * 1e-3
        mu = (20 * r + 1) / (r + 1)
        assert abs(lf.cn0_from_mu(mu) - cn0) < 1e-9


@pytest.mark.parametrize("offset", range(20))
def test_bit_sync_every_offset(offset):
    s = LockSignal(500, cn0_dbhz=35.0, seed=300 + offset, bit_offset=offset, phase0=0.03)
    i, q = s.prompt()
    assert lf.bit_sync(i, q) == offset
    syms = lf.symbols(i, offset)
    want = s.symbols()
    assert [x[0] for x in syms] == [w[0] for w in want]
    assert lf.bit_errors([x[1] for x in syms], [w[1] for w in want]) == 0


def test_phase_lock_locked_signal():
    s = LockSignal(1000, cn0_dbhz=40.0, seed=11, phase0=0.02, jitter_cycles=0.002)
    i, q = s.prompt()
    tr = lf.phase_lock(i, q)
    first_opt = int(np.argmax(tr.opt))
    first_pess = int(np.argmax(tr.pess))
    assert tr.opt[first_opt:].all() and first_opt < 10
    assert first_pess == first_opt + lf.LP
    assert tr.pess[first_pess:].all()


def test_phase_lock_noise_and_quadrature():
    s = LockSignal(1000, cn0_dbhz=None, seed=12)
    tr = lf.phase_lock(*s.prompt())
    assert not tr.pess.any()
    assert tr.opt.sum() < 60
    s = LockSignal(1000, cn0_dbhz=45.0, seed=13, phase0=0.125)
    tr = lf.phase_lock(*s.prompt())
    assert not tr.pess[100:].any() and not tr.opt[200:].any()


def test_residual_frequency():
    s = LockSignal(1000, cn0_dbhz=40.0, seed=14, freq_hz=5.0)
    assert abs(lf.residual_frequency(*s.prompt()) - 5.0) <= 1.0
    s = LockSignal(1000, cn0_dbhz=40.0, seed=15, freq_hz=-25.0, phase0=0.2)
    assert abs(lf.residual_frequency(*s.prompt()) + 25.0) <= 1.0
    s = LockSignal(1000, cn0_dbhz=40.0, seed=16, freq_hz=500.0, phase0=0.25)
    f = lf.residual_frequency(*s.prompt())
    assert abs(abs(f) - 500.0) <= 1.0
    # A false frequency lock at half the epoch rate fools the phase lock indicators.
    assert lf.phase_lock(*s.prompt()).pess[-1]
