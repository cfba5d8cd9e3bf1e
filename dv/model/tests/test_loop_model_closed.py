"""Closed loop of the bit-exact loop-engine model beside the independent floating-point loop, on
the same signals, against physical truth (the accumulator-level channel of dv/env/loop/loop_channel.py;
GPS L1 C/A at 4.092 Msps with 1 ms epochs unless said, random data bits, code Doppler, noise
of the C/N0 given; the lock results come from the channel's stand-in for the lock unit).

The model runs the unit page's recommended profiles (dv/env/loop/loop_profiles.py); the float loop
(acg_indep.loop_float) its own design from the thesis and loop theory. Both drive a replica that
applies each update two boundaries after its epoch. Where the model and the design agree bit
for bit, these runs show whether the algorithm itself does what the requirement asks.

* Pull-in from +-400 Hz and half a chip at 35, 40 and 45 dB-Hz: both lock on one Costas point
  with the code within 0.05 chip, and their carrier words agree with each other and with the
  truth; the pull-in range at 35 dB-Hz is printed (FIGURE loop_pullin_range, target >= 400 Hz,
  the requirement's range as the unit page states it).
* The supported Bp Tm edge at 20 ms epochs (third order 15 Hz, Bp Tm = 0.3; second order 12 Hz,
  0.24) with a 2 Hz initial error and a 20 Hz/s ramp at 35 dB-Hz: lock held, jitter about the
  mean near the linear theory, no static error for the third order (the earlier zero-delay
  coefficients diverged here).
* The long coherent integration over 20 ms data bits after bit sync (third order, 10 Hz): lock
  held across the change of profile, jitter near theory, the float loop alike.
* Host aiding across RESET, override and enable: +50 Hz of the Doppler given as aiding; after
  each event the carrier stays on the truth (no +50 Hz jump, no slip), as the float loop's.
* A data-bit change during the PLL pull-in with a third-order loop: no Costas slip; a
  four-quadrant PLL on the same signal does slip (the measure works).
* A spectrally inverted front end with the signed ratio -1/1540: the code stays aligned; with
  the ratio's sign wrong it does not.
* The lock unit's false-lock correction: a channel 50 Hz off, which the tracking PLL cannot pull
  in, locks after the correction; without it, it does not.
* A re-base (RESET here) with a first-order DLL: the code base takes the last update's code word,
  its noisy DLL correction included, which the first-order loop then holds as a static code
  error (a known issue of the page's re-base; the check is expected to fail).
"""

import math
import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from acg_indep.corr_float import CA_CHIP_HZ  # noqa: E402
from acg_indep.loop_float import TRACK, FloatLoop, LoopBands  # noqa: E402
from acg_model import loop  # noqa: E402
from env.loop import loop_profiles as lp  # noqa: E402
from env.loop.loop_channel import (CA_RATIO, LOCK_PESS, Channel, LockSource, ca_signal,  # noqa: E402
                              hz_word, nominal_chip_hz, run_float, run_model, word_hz)

DOPPLER = 2500.0


def theory_jitter(cn0_dbhz, bn, t):
    c = 10.0 ** (cn0_dbhz / 10.0)
    return math.sqrt(bn / c * (1.0 + 1.0 / (2.0 * t * c))) / (2.0 * math.pi)


def pair(cn0, doppler, seed, *, carr_hz, tau0=0.5, bits=True, inverted=False, periods=1,
         rate=0.0):
    """Two channels on the same signal (the same noise), for the model and the float loop."""
    chans = []
    for _ in range(2):
        sig = ca_signal(cn0=cn0, doppler=doppler, seed=seed, tau0=tau0, bits=bits,
                        inverted=inverted, rate=rate)
        chans.append(Channel(sig, carr_hz=carr_hz, chip_hz=nominal_chip_hz(DOPPLER),
                             epoch_periods=periods))
    return chans


def model_engine(set_defs, **prm):
    eng = loop.LoopEngine("handset")
    lp.program_model(loop, eng, 0, set_defs, lp.channel_params(loop, **prm))
    return eng


def locked(ch, first, last=None, rms_max=0.05):
    be = ch.branch_errors(first, last)
    return (len(ch.branches(first, last)) == 1 and float(np.sqrt(np.mean(be ** 2))) < rms_max
            and float(np.abs(ch.code_errors(first, last)).max()) < 0.05)


def mean_freq_error(ch, first, last=None):
    return float(np.mean(ch.freq_errors(first, last)))


def pull_in(cn0, offset, seed, epochs):
    ch_m, ch_f = pair(cn0, DOPPLER + offset, seed, carr_hz=DOPPLER)
    eng = model_engine(lp.recommended_sets(loop))
    run_model(ch_m, eng, epochs, LockSource())
    fl = FloatLoop(chip_hz=CA_CHIP_HZ, ratio=CA_RATIO)
    run_float(ch_f, fl, epochs)
    return ch_m, ch_f


def test_pullin_range_35dbhz():
    epochs = 3000
    pulled = {}
    for offset in (-450.0, -400.0, 400.0, 450.0):
        ch_m, ch_f = pull_in(35, offset, seed=61, epochs=epochs)
        pulled[offset] = locked(ch_m, epochs - 400)
        assert locked(ch_f, epochs - 400), f"the float loop did not pull in from {offset} Hz"
        if pulled[offset]:
            assert abs(mean_freq_error(ch_m, epochs - 300)) < 1.0
            assert abs(mean_freq_error(ch_m, epochs - 300)
                       - mean_freq_error(ch_f, epochs - 300)) < 1.0
    side = {}
    for sign in (-1, 1):
        side[sign] = max([0.0] + [abs(o) for o in pulled if o * sign > 0 and all(
            pulled[x] for x in pulled if x * sign > 0 and abs(x) <= abs(o))])
    figure = min(side.values())
    print(f"FIGURE loop_pullin_range {figure:.0f} Hz target >=400")
    assert figure >= 400, f"pull-in at 35 dB-Hz: {pulled}"


@pytest.mark.parametrize("cn0, offset", [(40, -400.0), (45, 400.0), (45, -400.0)])
def test_pullin_400hz_half_chip(cn0, offset):
    epochs = 1800
    ch_m, ch_f = pull_in(cn0, offset, seed=62 + cn0, epochs=epochs)
    first = epochs - 400
    assert locked(ch_m, first), "the model did not pull in"
    assert locked(ch_f, first), "the float loop did not pull in"
    fm, ff = mean_freq_error(ch_m, first), mean_freq_error(ch_f, first)
    assert abs(fm) < 1.0 and abs(ff) < 1.0 and abs(fm - ff) < 1.0, (fm, ff)


@pytest.mark.parametrize("third, bp", [(True, 15.0), (False, 12.0)])
def test_bn_t_edge_20ms_epochs(third, bp):
    t = 20e-3
    epochs = 300
    ch_m, ch_f = pair(35, DOPPLER + 2.0, seed=71, carr_hz=DOPPLER, tau0=0.05, bits=False,
                      periods=20, rate=20.0)
    track = lp.one_set(loop, bp=bp, third=third, t=t, ns=4092 * 20, bc=0.5)
    eng = model_engine({0: track, 1: track, 2: track})
    always = {e: LOCK_PESS for e in range(epochs)}
    run_model(ch_m, eng, epochs, LockSource(force=always, epoch_periods=20))
    fl = FloatLoop(chip_hz=CA_CHIP_HZ, ratio=CA_RATIO, pilot=False, pullin_s=0.0,
                   bands=LoopBands(pll=bp, pll_third=third, fll_assist=0.0, dll=0.5))
    run_float(ch_f, fl, epochs)
    want = theory_jitter(35, bp, t)
    for name, ch in (("model", ch_m), ("float", ch_f)):
        be = ch.branch_errors(100)
        assert len(ch.branches(100)) == 1, f"{name}: cycle slip at Bp T = {bp * t}"
        # The jitter about the mean; a second-order loop keeps a static error on the ramp
        # (about 0.1 cycle here), a third-order one none.
        rms = float(np.std(be))
        assert rms < 1.6 * want, (name, rms, want)
        if third:
            assert abs(float(np.mean(be))) < 0.02, (name, float(np.mean(be)))


@pytest.mark.parametrize("cn0", [35, 45])
def test_long_integration_after_bit_sync(cn0):
    epochs, sync = 3600, 1400
    ch_m, ch_f = pair(cn0, DOPPLER + 100.0, seed=81, carr_hz=DOPPLER)
    eng = model_engine(lp.recommended_sets(loop))
    outs = run_model(ch_m, eng, epochs, LockSource(bit_sync_from=sync))
    fl = FloatLoop(chip_hz=CA_CHIP_HZ, ratio=CA_RATIO, bands=LoopBands(pll_long=10.0))
    run_float(ch_f, fl, epochs, bit_sync_from=sync)
    assert outs[-1]["trace"]["profile"] == "long" and fl.profile == "long"
    first_long = next(e for e, o in enumerate(outs) if o["trace"]["profile"] == "long")
    assert first_long >= sync
    want = theory_jitter(cn0, 10.0, 20e-3)
    for name, ch in (("model", ch_m), ("float", ch_f)):
        assert len(ch.branches(first_long - 200)) == 1, f"{name}: slip around the long profile"
        rms = float(np.sqrt(np.mean(ch.branch_errors(epochs - 1000) ** 2)))
        assert rms < 2.0 * want + 0.002, (name, rms, want)
        assert float(np.abs(ch.code_errors(epochs - 1000)).max()) < 0.05


def test_aiding_across_reset_override_enable():
    """+50 Hz of the Doppler comes from the host aiding: the base words sit at 2,500 Hz, the
    signal at 2,550 Hz. Events once locked: RESET, override on (the words in force) and off,
    enable off and on."""
    aid = hz_word(50.0)
    epochs = 2600
    ch_m, ch_f = pair(40, DOPPLER + 50.0, seed=91, carr_hz=DOPPLER + 50.0, tau0=0.1)
    eng = model_engine(lp.recommended_sets(loop), carr_aid=aid)
    events_m, events_f = {}, {}

    def at(e, fm, ff):
        events_m[e] = fm
        events_f[e] = ff

    def words_m():
        return ch_m.in_force(ch_m.epoch)

    def ctrl(**change):
        def fn():
            eng.write_params(0, dict(eng.params[0], **change), {loop.GROUP_CTRL})
        return fn

    def override_on():
        code_w, carr_w = words_m()
        eng.write_params(0, dict(eng.params[0], carr_ovr=carr_w, code_ovr=code_w),
                         {loop.GROUP_OVR})
        ctrl(override=1)()

    def f_rebase(ch, fl):
        fl.rebase(word_hz(ch.in_force(ch.epoch)[1]), TRACK)

    def f_override(on):
        def fn(ch, fl):
            ch.override_words = ch.in_force(ch.epoch) if on else None
            if not on:
                f_rebase(ch, fl)
        return fn

    def f_enable(on):
        def fn(ch, fl):
            ch.loop_off = not on
            if on:
                f_rebase(ch, fl)
        return fn

    at(1200, lambda: eng.reset_state(0), f_rebase)
    at(1500, override_on, f_override(True))
    at(1600, ctrl(override=0), f_override(False))
    at(1900, ctrl(enable=0), f_enable(False))
    at(2000, ctrl(enable=1), f_enable(True))
    run_model(ch_m, eng, epochs, LockSource(), events=events_m)
    fl = FloatLoop(chip_hz=CA_CHIP_HZ, ratio=CA_RATIO)
    run_float(ch_f, fl, epochs, events=events_f)
    for name, ch in (("model", ch_m), ("float", ch_f)):
        assert locked(ch, 1100, 1200), f"{name}: not locked before the events"
        # No slip while the loop runs; the phase is not tracked with the override on or the
        # loop disabled, so each of those windows may end on another lock point.
        for first, last in ((1100, 1500), (1650, 1900), (2050, epochs)):
            assert len(ch.branches(first, last)) == 1, f"{name}: slip in {first} .. {last}"
        # The words include the phase corrections of the controller: judge 10-epoch means.
        f = ch.freq_errors(1190)
        worst = float(np.abs(np.convolve(f, np.ones(10) / 10.0, "valid")).max())
        assert worst < 10.0, f"{name}: carrier {worst:.1f} Hz off after an event"
        for e in (1200, 1500, 1600, 1900, 2000):
            jump = float(np.mean(ch.freq_errors(e + 2, e + 30)))
            assert abs(jump) < 3.0, f"{name}: {jump:+.1f} Hz after the event at epoch {e}"


@pytest.mark.parametrize("pilot", [0, 1])
def test_data_change_during_pll_pullin_third_order(pilot):
    """A constant bit sequence but one change, at the first bit edge while the carrier is still
    more than 1 Hz off; the pull-in set has a third-order PLL (15 Hz) with the wide FLL."""
    epochs = 1200
    sets = lp.recommended_sets(loop, pull_third=True, pull_bp=15.0)

    def run(flip):
        ch, _ = pair(40, DOPPLER + 25.0, seed=101, carr_hz=DOPPLER, tau0=0.05, bits=False)
        if flip is not None:
            ch.sig.bits = np.where(np.arange(4000) * 20 >= flip, -1.0, 1.0)
        eng = model_engine(sets, pilot=pilot)
        run_model(ch, eng, epochs, LockSource())
        return ch

    probe = run(None)
    fe = np.abs(probe.freq_errors())
    flip = next(20 * k for k in range(1, 60) if fe[20 * k] > 1.0 and fe[20 * k + 20] < 3.0)
    ch = run(flip)
    assert abs(ch.freq_errors()[flip]) > 1.0, "the change must fall during the pull-in"
    final = sorted(probe.branches(epochs - 100))
    if pilot:
        assert len(ch.branches(flip - 5)) >= 2, "a four-quadrant PLL should move half a cycle"
    else:
        assert sorted(ch.branches(flip - 5)) == final, \
            f"Costas slip: {sorted(ch.branches(flip - 5))} against {final}"
        assert locked(ch, epochs - 300)


@pytest.mark.parametrize("sign_right", [True, False])
def test_inverted_front_end_signed_ratio(sign_right):
    """Physical Doppler -4,000 Hz, seen as +4,000 Hz through the inverted front end; the
    acquisition left the carrier 400 Hz off (words at +4,400 Hz, code at the chip rate of
    -4,400 Hz): the carrier aiding of the code, FC R with R = -1/1540, must bring the code rate
    along as the carrier loop removes the 400 Hz."""
    ratio = -loop.RATIO_L1 if sign_right else loop.RATIO_L1
    epochs = 2500
    sig = ca_signal(cn0=45, doppler=-4000.0, seed=111, tau0=0.0, inverted=True)
    ch = Channel(sig, carr_hz=4400.0, chip_hz=nominal_chip_hz(-4400.0))
    eng = model_engine(lp.recommended_sets(loop, bc_pull=0.5, bc=0.5), ratio=ratio)
    run_model(ch, eng, epochs, LockSource())
    assert locked(ch, epochs - 300, rms_max=0.05) or not sign_right
    worst = float(np.abs(ch.code_errors(epochs - 500)).max())
    if sign_right:
        assert worst < 0.05, worst
    else:
        assert worst > 0.1, f"a wrong aiding sign should show ({worst} chip)"


@pytest.mark.parametrize("corrected", [True, False])
def test_false_lock_correction(corrected):
    epochs = 900
    ch, _ = pair(45, DOPPLER, seed=121, carr_hz=DOPPLER + 50.0, tau0=0.05, bits=False)
    track = lp.recommended_sets(loop)[1]
    eng = model_engine({0: track, 1: track, 2: track})
    corr = {300: (-hz_word(50.0)) & 0xFFFF_FFFF} if corrected else {}
    force = {e: LOCK_PESS | (32 if e in corr else 0) for e in range(epochs)}
    outs = run_model(ch, eng, epochs, LockSource(force=force, corrections=corr))
    if corrected:
        assert outs[300]["trace"]["init"] and outs[300]["record"]["lock"]["fll_corr"] == 1
        assert outs[300]["update"]["carr_rate"] == (ch.words[300][1] + corr[300]) % 2 ** 32
        assert len(ch.branches(epochs - 400)) == 1, "no carrier lock after the correction"
        assert float(np.sqrt(np.mean(ch.branch_errors(epochs - 400) ** 2))) < 0.03
        assert abs(mean_freq_error(ch, epochs - 400)) < 1.0
    else:
        assert len(ch.branches(epochs - 400)) > 1, "the PLL alone should not pull in 50 Hz"


@pytest.mark.xfail(strict=True, reason="a re-base keeps the first-order DLL's last correction "
                   "in the code base: a static code error until the next re-base "
                   "(doc/known_issues.rst)")
def test_code_rebase_leaves_no_static_error():
    """Ten RESETs of a channel in tracking (45 dB-Hz, first-order DLL of 1 Hz): after each, the
    code error settles to a static value; the re-base BK = code_rate - HK - KA takes the word
    of the last update, whose FK (4 Bc times that epoch's noisy code error) then stays in the
    base, so the loop holds tau = FK / (4 Bc) instead of 0."""
    epochs = 1000 + 10 * 300
    ch, _ = pair(45, DOPPLER, seed=131, carr_hz=DOPPLER, tau0=0.0, bits=False)
    eng = model_engine(lp.recommended_sets(loop))
    resets = {1000 + 300 * k: (lambda: eng.reset_state(0)) for k in range(10)}
    run_model(ch, eng, epochs, LockSource(), events=resets)
    static = [float(np.mean(ch.code_errors(e + 150, e + 300))) for e in sorted(resets)]
    assert max(abs(x) for x in static) < 0.05, [round(x, 3) for x in static]
