"""The independent floating-point loop (acg_indep.loop_float) against physical truth, on the
accumulator-level channel of dv/env/loop/loop_channel.py: the reference the bit-exact model is
compared with must itself do what loop theory says.

* Thermal phase jitter of the PLL alone (third order, 15 Hz, 1 ms) against the textbook
  sigma = sqrt(Bn / (C/N0) (1 + 1 / (2 T C/N0))) / (2 pi) cycles at 35, 40 and 45 dB-Hz;
* pull-in from +-400 Hz and half a chip at 35, 40 and 45 dB-Hz with data bits and code Doppler
  (the receiver started 400 Hz off a 2,500 Hz Doppler): lock on one Costas point, the code
  within 0.05 chip;
* the long coherent integration over each 20 ms data bit after bit sync with a third-order
  15 Hz PLL (Bn T = 0.3, across the two-epoch update delay): stable, jitter near theory;
* a data-bit change at the first bit edge five epochs or more after the PLL starts (third
  order): no Costas slip, while a four-quadrant PLL moves by half a cycle (the slip measure
  detects a slip where one happens);
* a spectrally inverted front end with a negative code-to-carrier ratio: the code stays
  aligned, and with the ratio's sign wrong it does not (the check can fail).
"""

import math
import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from acg_indep.corr_float import CA_CHIP_HZ  # noqa: E402
from acg_indep.loop_float import TRACK, FloatLoop, LoopBands  # noqa: E402
from env.loop.loop_channel import CA_RATIO, Channel, ca_signal, nominal_chip_hz, run_float  # noqa: E402

DOPPLER = 2500.0


def theory_jitter(cn0_dbhz: float, bn: float, t: float) -> float:
    c = 10.0 ** (cn0_dbhz / 10.0)
    return math.sqrt(bn / c * (1.0 + 1.0 / (2.0 * t * c))) / (2.0 * math.pi)


def float_channel(cn0, offset, seed, *, tau0=0.5, bands=None, ratio=CA_RATIO, inverted=False,
                  pullin_s=0.8, bits=True, pilot=False):
    sign = -1.0 if inverted else 1.0
    sig = ca_signal(cn0=cn0, doppler=DOPPLER + offset, seed=seed, tau0=tau0, bits=bits,
                    inverted=inverted)
    ch = Channel(sig, carr_hz=sign * DOPPLER, chip_hz=nominal_chip_hz(DOPPLER))
    fl = FloatLoop(chip_hz=CA_CHIP_HZ, ratio=ratio, bands=bands, pullin_s=pullin_s,
                   pilot=pilot)
    return ch, fl


def track_start(fl) -> int:
    return next(k for k, h in enumerate(fl.history) if h[1] == TRACK)


@pytest.mark.parametrize("cn0", [35, 40, 45])
def test_float_pll_jitter_matches_theory(cn0):
    ch, fl = float_channel(cn0, 0.0, seed=11, tau0=0.0, pullin_s=0.02,
                           bands=LoopBands(pll=15.0, fll_assist=0.0))
    run_float(ch, fl, 1600)
    be = ch.branch_errors(400)
    rms = float(np.sqrt(np.mean(be ** 2)))
    want = theory_jitter(cn0, 15.0, 1e-3)
    assert len(ch.branches(400)) == 1, "cycle slip"
    assert 0.7 * want < rms < 1.4 * want, (rms, want)


@pytest.mark.parametrize("cn0", [35, 40, 45])
@pytest.mark.parametrize("offset", [-400.0, 400.0])
def test_float_pullin_400hz_half_chip(cn0, offset):
    ch, fl = float_channel(cn0, offset, seed=20 + cn0)
    run_float(ch, fl, 2000)
    tail = slice(1500, None)
    assert len(ch.branches(1500)) == 1, "not locked on one Costas point"
    assert float(np.sqrt(np.mean(ch.branch_errors(1500) ** 2))) < 3 * theory_jitter(
        cn0, 15.0, 1e-3) + 0.005
    assert float(np.abs(ch.code_errors(1500)).max()) < 0.05
    assert abs(float(np.mean(ch.freq_errors()[tail]))) < 1.0


@pytest.mark.parametrize("cn0", [35, 45])
def test_float_long_integration_bn_t_03(cn0):
    bands = LoopBands(pll_long=15.0)
    ch, fl = float_channel(cn0, 200.0, seed=31)
    run_float(ch, fl, 3600, bit_sync_from=1200)
    assert fl.profile == "long"
    be = ch.branch_errors(2400)
    rms = float(np.sqrt(np.mean(be ** 2)))
    want = theory_jitter(cn0, bands.pll_long, 20e-3)
    assert len(ch.branches(1200)) == 1, "cycle slip"
    assert rms < 1.5 * want, (rms, want)


@pytest.mark.parametrize("pilot", [False, True])
def test_float_data_change_during_pll_pullin(pilot):
    # A constant bit sequence but one change, at the first bit edge at least five epochs after
    # the PLL starts (the FLL leaves a few hertz, so the third-order PLL is still pulling in).
    ch, fl = float_channel(40, 300.0, seed=41, bits=False, pilot=pilot)
    ch_probe, probe = float_channel(40, 300.0, seed=41, bits=False, pilot=pilot)
    run_float(ch_probe, probe, 900)
    start = track_start(probe)
    flip = 20 * math.ceil((start + 5) / 20)         # the first bit edge five epochs on
    ch.sig.bits = np.where(np.arange(4000) * 20 >= flip, -1.0, 1.0)
    run_float(ch, fl, 1800)
    assert track_start(fl) == start
    assert abs(ch.freq_errors()[flip]) > 0.5, "the change must fall during the PLL pull-in"
    if pilot:
        # A four-quadrant PLL is data sensitive: it moves by half a cycle (the measure works).
        assert len(ch.branches(start)) == 2, sorted(ch.branches(start))
    else:
        assert len(ch.branches(start)) == 1, f"Costas slip: {sorted(ch.branches(start))}"


@pytest.mark.parametrize("sign_right", [True, False])
def test_float_inverted_front_end_code_aiding(sign_right):
    ratio = -CA_RATIO if sign_right else CA_RATIO
    bands = LoopBands(dll=0.5, dll_wide=0.5)
    sig = ca_signal(cn0=45, doppler=-4000.0, seed=51, tau0=0.0, inverted=True)
    # The receiver knows the Doppler: the carrier word is its negation (inverted spectrum).
    ch = Channel(sig, carr_hz=4000.0, chip_hz=nominal_chip_hz(-4000.0))
    fl = FloatLoop(chip_hz=CA_CHIP_HZ, ratio=ratio, bands=bands, pullin_s=0.2)
    run_float(ch, fl, 1500)
    worst = float(np.abs(ch.code_errors(500)).max())
    if sign_right:
        assert worst < 0.05, worst
    else:
        assert worst > 0.1, f"a wrong aiding sign should show ({worst} chip)"
