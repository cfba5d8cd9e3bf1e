"""The independent search's own GPS L1 C/A generator (acg_indep.gps_ca_code) against the first
ten chips of every PRN in octal from Navstar GPS Space Segment/Navigation User Segment
Interfaces (IS-GPS-200), code phase assignments table, against the balance and correlation
properties of a Gold code, and against the model's direct C/A codes."""

import numpy as np
import pytest

import acg_model
from acg_indep import gps_ca_code

# First 10 chips in octal, PRN 1..32 (chip 0 is the most significant bit).
FIRST_CHIPS_OCTAL = (
    0o1440, 0o1620, 0o1710, 0o1744, 0o1133, 0o1455, 0o1131, 0o1454, 0o1626, 0o1504, 0o1642,
    0o1750, 0o1764, 0o1772, 0o1775, 0o1776, 0o1156, 0o1467, 0o1633, 0o1715, 0o1746, 0o1763,
    0o1063, 0o1706, 0o1743, 0o1761, 0o1770, 0o1774, 0o1127, 0o1453, 0o1625, 0o1712)


@pytest.mark.parametrize("prn", range(1, 33))
def test_first_ten_chips(prn):
    chips = gps_ca_code(prn)
    value = int("".join(str(int(c)) for c in chips[:10]), 2)
    assert value == FIRST_CHIPS_OCTAL[prn - 1], f"PRN {prn}: {value:o}"


@pytest.mark.parametrize("prn", (1, 7, 19, 32))
def test_gold_properties(prn):
    chips = gps_ca_code(prn)
    assert len(chips) == 1023
    assert int(chips.sum()) == 512          # 512 ones, 511 zeros
    pm = 1.0 - 2.0 * chips
    # Periodic autocorrelation of a Gold code of degree 10 takes -1, -65 or 63 off the peak.
    auto = np.real(np.fft.ifft(np.fft.fft(pm) * np.conj(np.fft.fft(pm))))
    assert round(auto[0]) == 1023
    assert set(np.round(auto[1:]).astype(int)) <= {-1, -65, 63}
    other = 1.0 - 2.0 * gps_ca_code(prn % 32 + 1)
    cross = np.real(np.fft.ifft(np.fft.fft(pm) * np.conj(np.fft.fft(other))))
    assert set(np.round(cross).astype(int)) <= {-1, -65, 63}


def test_agrees_with_model_codes():
    for prn in range(1, 33):
        assert np.array_equal(gps_ca_code(prn), np.asarray(acg_model.gps_ca_chips(prn)) & 1), prn


def test_bad_prn():
    with pytest.raises(ValueError):
        gps_ca_code(33)
