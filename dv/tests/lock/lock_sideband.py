"""False-frequency-lock scenarios of the lock unit's tests: GPS L1 C/A channels (1 ms epochs,
20 ms bits, symbol timing from the code) whose carrier runs freq_hz off with the phase centred
on the bits, as a carrier loop locked on the 25 Hz data sideband holds it; detection and
automatic correction on, the correction word half the symbol rate at 4.092 Msps."""

from __future__ import annotations

from acg_indep import lock_float as lf
from acg_model import lock
from lock_test_base import FS_HZ

CORR = lock.corr_word(50.0, FS_HZ)
# The unit page's detection time ("Detection time and false alarms"): flagged at the end of the
# first decision period, on a code-timed channel started at epoch 0 at epoch 1,019 at the latest.
LATEST = 1019


def sideband_signal(test, freq_hz, cn0, offset, seed, n, skew=0.0):
    """The channel's signal; skew (cycles) moves the mid-bit phase off the real axis."""
    return test.signal(n, cn0_dbhz=cn0, bit_offset=offset, freq_hz=freq_hz,
                       phase0=skew - freq_hz * (offset + 10) * 1e-3, seed=seed)


def corrections(outs):
    """[(epoch, carr_corr)] of the outputs that carry fll_corr."""
    return [(k, lk["carr_corr"]) for k, (_, lk) in enumerate(outs) if lk["fll_corr"]]


def judge(test, name, sig, outs, freq_hz):
    """Problems of one channel: a false lock (|freq| >= 20 Hz) must be flagged, with the
    status bit, a correction of CORR towards the float's residual frequency, first at epoch
    LATEST at the latest; a true lock must not be."""
    f_res = lf.residual_frequency(*sig.prompt())
    corr = corrections(outs)
    flagged = [k for k, (_, lk) in enumerate(outs) if lk["status"] & lock.ST_FALSE]
    test.report(f"{name}: residual {f_res:+.0f} Hz (float), corrections at {corr[:3]}, "
                f"false_lock on {len(flagged)} epochs")
    if abs(freq_hz) < 20.0:
        return [f"{name}: flagged"] if corr or flagged else []
    if abs(f_res - freq_hz) > 1.0:
        return [f"{name}: the float reference measures {f_res} Hz"]
    if not corr:
        return [f"{name}: not flagged"]
    k0, c0 = corr[0]
    probs = []
    if (c0 > 0) != (f_res > 0) or abs(c0) != CORR:
        probs.append(f"{name}: correction {c0} for a residual of {f_res:+.0f} Hz")
    if k0 > LATEST:
        probs.append(f"{name}: first correction at epoch {k0}, after epoch {LATEST}")
    if k0 not in flagged:
        probs.append(f"{name}: correction at epoch {k0} without the false_lock bit")
    return probs
