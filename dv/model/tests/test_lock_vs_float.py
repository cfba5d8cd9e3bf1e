"""The lock unit's fixed-point model (acg_model.lock) against the independent floating-point
reference (acg_indep.lock_float) and the signal's truth, on the accumulator-level signals of
dv/env/lock/lock_signal.py (1 ms epochs, 20 ms data bits, the unit's reset parameters):

* C/N0 one second after the start within 1 dB of the true C/N0 at 30, 35, 40 and 45 dB-Hz
  (symbol timing from the code, blocks aligned to the bits) and within 1 dB of the float
  estimate; within 2 dB at 25 dB-Hz; after bit sync by energy search, within 1 dB as well;
* bit sync by energy search at each of the 20 offsets at 35 dB-Hz: the model's edge equals
  the float search's and the true one, the symbols after sync equal the transmitted bits and
  the float demodulation;
* the phase lock indicators agree with the float detector on a locked signal (both set at the
  end, the same value on at least 99 % of the epochs) and on noise alone (never pessimistic);
* a false frequency lock on the 25 Hz data sideband is flagged with a correction towards the
  float's residual frequency; a true lock and a 5 Hz error are not flagged.
"""

import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from acg_indep import lock_float as lf  # noqa: E402
from acg_model import lock  # noqa: E402
from env.lock.lock_signal import LockSignal  # noqa: E402

SIGMA = 4000.0
PS = lock.prompt_shift_for(SIGMA)
FS_HZ = 4.092e6


def model_run(sig, **prm):
    u = lock.LockUnit("wearable")
    p = dict(enable=1, mode=2, fp=1, ps=PS, win=20, sym_len=20,
             sym_ofs=(20 - sig.bit_offset) % 20, cn0_ofs=7680)
    p.update(prm)
    assert not lock.param_errors(lock.default_params() | p, 4)
    u.write_params(0, p)
    return [u.process(e) for e in sig.epochs(0)], u


def flag(out, bit):
    return np.array([bool(x["status"] & bit) for x in out])


@pytest.mark.parametrize("cn0", [30.0, 35.0, 40.0, 45.0])
def test_cn0_one_second(cn0):
    for seed in range(4):
        s = LockSignal(1000, cn0_dbhz=cn0, sigma=SIGMA, seed=400 + seed,
                       bit_offset=(7 * seed) % 20, phase0=0.05 * seed)
        out, _ = model_run(s)
        got = out[-1]["cn0"] / 256.0
        i, q = s.prompt()
        flt = lf.cn0_nwpr(i, q, start=s.bit_offset)
        assert abs(got - cn0) <= 1.0, f"seed {seed}: model {got:.2f} for {cn0}"
        assert abs(got - flt) <= 1.0, f"seed {seed}: model {got:.2f}, float {flt:.2f}"
        assert out[-1]["status"] & lock.ST_CODE and out[-1]["status"] & lock.ST_CN0_VALID


def test_cn0_25dbhz():
    for seed in range(4):
        s = LockSignal(1000, cn0_dbhz=25.0, sigma=SIGMA, seed=500 + seed, bit_offset=seed)
        out, _ = model_run(s)
        assert abs(out[-1]["cn0"] / 256.0 - 25.0) <= 2.0


def test_cn0_after_energy_search():
    s = LockSignal(3600, cn0_dbhz=35.0, sigma=SIGMA, seed=41, bit_offset=13)
    out, u = model_run(s, mode=1)
    sync = flag(out, lock.ST_SYNC)
    first = int(np.argmax(sync))
    assert sync[first:].all() and first + 1000 < 3600
    assert abs(out[first + 1000]["cn0"] / 256.0 - 35.0) <= 1.0


@pytest.mark.parametrize("offset", range(20))
def test_bit_sync_every_offset(offset):
    n = 3000
    s = LockSignal(n, cn0_dbhz=35.0, sigma=SIGMA, seed=600 + offset, bit_offset=offset,
                   phase0=0.02)
    out, u = model_run(s, mode=1)
    i, q = s.prompt()
    want_edge = (offset - 1) % 20            # the bin of the epochs that end a bit
    assert lf.bit_sync(i, q) == (want_edge + 1) % 20 == offset
    sync = flag(out, lock.ST_SYNC)
    assert sync.any(), "no bit sync within three seconds"
    first = int(np.argmax(sync))
    assert sync[first:].all() and u.state[0].edge == want_edge
    # The earliest decision: the first round ends at k = 2 L - 1, NCONF rounds of votes.
    assert first >= 2 * 20 - 1 + 49 * 20
    truth = {last: bit for last, bit in s.symbols()}
    flt = {last: bit for last, bit, _ in lf.symbols(i, offset)}
    valid = [(k, x) for k, x in enumerate(out) if x["sym_valid"]]
    assert len(valid) >= (n - first) // 20 - 2
    for k, x in valid:
        assert x["sym_end"] and k in truth
        assert x["sym_bit"] == truth[k] == flt[k], f"symbol ending at epoch {k}"
        assert (x["sym_soft"] < 0) == bool(x["sym_bit"])
    ends = [k for k, x in enumerate(out) if x["sym_end"]]
    assert all(k in truth for k in ends)


def test_phase_lock_locked_signal():
    s = LockSignal(1000, cn0_dbhz=40.0, sigma=SIGMA, seed=7, phase0=0.03, jitter_cycles=0.0005)
    out, _ = model_run(s)
    i, q = s.prompt()
    tr = lf.phase_lock(i / 2 ** PS, q / 2 ** PS)
    opt, pess = flag(out, lock.ST_OPT), flag(out, lock.ST_PESS)
    assert opt[-1] and pess[-1] and tr.opt[-1] and tr.pess[-1]
    assert (opt == tr.opt).mean() >= 0.99 and (pess == tr.pess).mean() >= 0.99
    assert pess[lf.LP + 10:].all()


def test_noise_alone():
    s = LockSignal(1000, cn0_dbhz=None, sigma=SIGMA, seed=8)
    out, _ = model_run(s)
    i, q = s.prompt()
    tr = lf.phase_lock(i, q)
    assert not flag(out, lock.ST_PESS).any() and not tr.pess.any()
    assert not flag(out, lock.ST_CODE).any()
    assert out[-1]["cn0"] < 20 * 256


def test_quadrature_phase_not_locked():
    s = LockSignal(1000, cn0_dbhz=45.0, sigma=SIGMA, seed=9, phase0=0.125)
    out, _ = model_run(s)
    i, q = s.prompt()
    tr = lf.phase_lock(i, q)
    assert not flag(out, lock.ST_PESS)[100:].any() and not tr.pess[100:].any()
    assert out[-1]["status"] & lock.ST_CODE             # the code is still locked


def sideband(freq_hz, offset, seed, n=2200):
    """A channel whose carrier runs freq_hz off with the phase centred on the bits (a false
    lock on the data sideband at 25 Hz keeps the mid-bit phase on the real axis)."""
    phase0 = -freq_hz * (offset + 10) * 1e-3
    return LockSignal(n, cn0_dbhz=40.0, sigma=SIGMA, seed=seed, bit_offset=offset,
                      freq_hz=freq_hz, phase0=phase0)


# The unit page's drift is, for each full symbol, sgn(SS) (Qp_last - Qp_first): on the 25 Hz
# sideband the quadrature prompt runs from one side of the in-phase axis to the other over each
# bit, so the drift is about 2 A per bit against the threshold |SS| / 16 (the page's "Detection
# time and false alarms"); the decision counts only in code lock.
def test_false_lock_on_the_sideband():
    corr = lock.corr_word(50.0, FS_HZ)
    for freq in (25.0, -25.0):
        s = sideband(freq, 6, 12)
        out, _ = model_run(s, fl_en=1, fl_auto=1, corr=corr)
        i, q = s.prompt()
        f_res = lf.residual_frequency(i, q)
        assert abs(f_res - freq) <= 1.0
        assert not lf.phase_lock(i, q).pess[-1]
        corrs = [(k, x["carr_corr"]) for k, x in enumerate(out) if x["fll_corr"]]
        assert corrs, "no false lock flagged"
        k0, c0 = corrs[0]
        assert np.sign(c0) == np.sign(f_res) and abs(c0) == corr
        # the first decision: NFL = 50 valid symbols after the first symbol end, on a
        # code-timed channel started at epoch 0 at epoch 1,019 at the latest (the page's
        # "Detection time and false alarms")
        assert k0 <= 1019 and flag(out, lock.ST_FALSE)[k0]


@pytest.mark.parametrize("freq", [0.0, 5.0])
def test_no_false_lock(freq):
    s = sideband(freq, 3, 13)
    out, _ = model_run(s, fl_en=1, fl_auto=1, corr=1000)
    assert not any(x["fll_corr"] for x in out)
    assert not flag(out, lock.ST_FALSE).any()


def test_false_lock_sideband_strong():
    """At 50 dB-Hz the bits' first and last prompts have a reliable sign and the centred 25 Hz
    sideband lock is flagged, each second, with the correction towards the residual
    frequency."""
    corr = lock.corr_word(50.0, FS_HZ)
    for freq in (25.0, -25.0):
        s = LockSignal(2200, cn0_dbhz=50.0, sigma=SIGMA, seed=14, bit_offset=6, freq_hz=freq,
                       phase0=-freq * 16e-3)
        out, _ = model_run(s, fl_en=1, fl_auto=1, corr=corr)
        f_res = lf.residual_frequency(*s.prompt())
        corrs = [(k, x["carr_corr"]) for k, x in enumerate(out) if x["fll_corr"]]
        assert [k for k, _ in corrs] == [1005, 2005]
        assert all(np.sign(c) == np.sign(f_res) and abs(c) == corr for _, c in corrs)
        fl = flag(out, lock.ST_FALSE)
        assert not fl[:1005].any() and fl[1005:].all()
