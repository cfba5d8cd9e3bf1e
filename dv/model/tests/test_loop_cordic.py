"""CORDIC angle of the loop engine against floating-point atan2.

ANG(x, y) is four-quadrant; the Costas phase error is h(ANG), the angle modulo half a cycle, so a
sign change of the prompt (a data bit) moves ANG by exactly half a cycle and leaves h(ANG)
unchanged. The zero vector has no angle: ANG(0, 0) = 0, not the sum of the table (+0.277 cycle,
a +100 degree phase error or a +277 Hz frequency kick in the earlier design).

Error bound of ANG(x, y) against atan2(y, x) in units of 2^-16 cycle, derived from the
algorithm rather than fitted: the angle left after 15 iterations (atan(2^-14), 0.64 unit), the
rounding of the 15 table entries (their summed error, 0.79 unit), the final floor of Z / 4
(below 1 unit) and, per iteration, the truncated shift of X into Y, which turns the vector by at
most 1 / |V_i| rad with |V_i| >= 4 |(x, y)| (15 / (4 |v|) rad in all). For a block-normalized
input (max(|x|, |y|) >= 2^14) the bound is 4.8 units, 0.026 degree.
"""

import math
import random

import numpy as np

from acg_model import loop

UNITS_PER_RAD = 2 ** 16 / (2 * math.pi)


def bound(x: int, y: int) -> float:
    residual = math.atan(2.0 ** -14) * UNITS_PER_RAD
    table = sum(abs(loop.ATAN_TABLE[i] / 4 - 2 ** 16 * math.atan(2.0 ** -i) / (2 * math.pi))
                for i in range(15))
    mag = math.hypot(x, y)
    return residual + table + 1.0 + 15.0 / (4.0 * mag) * UNITS_PER_RAD


def wrap_units(d: float) -> float:
    return (d + 2 ** 15) % 2 ** 16 - 2 ** 15


def random_vectors(rng, n, lo, hi):
    out = []
    while len(out) < n:
        mag = rng.uniform(lo, hi)
        ang = rng.uniform(-math.pi, math.pi)
        x = min(max(int(round(mag * math.cos(ang))), -2 ** 15), 2 ** 15 - 1)
        y = min(max(int(round(mag * math.sin(ang))), -2 ** 15), 2 ** 15 - 1)
        if (x, y) != (0, 0):
            out.append((x, y))
    return out


def test_atan_table_formula():
    assert loop.atan_table_formula() == loop.ATAN_TABLE
    assert sum(loop.ATAN_TABLE) == 72729


def test_cordic_four_quadrant():
    rng = random.Random(11)
    worst_norm = 0.0
    for lo, hi in ((2 ** 14, 2 ** 15 * 1.414), (2 ** 10, 2 ** 14), (4, 2 ** 10)):
        for x, y in random_vectors(rng, 6000, lo, hi):
            got = loop.cordic_angle(x, y)
            assert -2 ** 15 <= got < 2 ** 15
            err = abs(wrap_units(got - math.atan2(y, x) * UNITS_PER_RAD))
            assert err <= bound(x, y), f"ANG({x}, {y}) = {got}: error {err:.2f}"
            if max(abs(x), abs(y)) >= 2 ** 14:
                worst_norm = max(worst_norm, err)
    assert worst_norm <= 4.8


def test_cordic_costas_half_plane():
    """h(ANG) is atan(y/x) within +-0.25 cycle; the sign of the vector does not matter."""
    rng = random.Random(12)
    for x, y in random_vectors(rng, 8000, 2 ** 12, 2 ** 15 * 1.414):
        got = loop.half_cycle(loop.cordic_angle(x, y))
        ref = math.atan(y / x) * UNITS_PER_RAD if x else math.copysign(2 ** 14, y)
        err = abs((got - ref + 2 ** 14) % 2 ** 15 - 2 ** 14)
        assert err <= bound(x, y), f"h(ANG({x}, {y})) = {got}, atan {ref:.1f}"
        assert -2 ** 14 <= got < 2 ** 14
        if x != 0 and -2 ** 15 < x and -2 ** 15 < y:
            a, b = loop.cordic_angle(x, y), loop.cordic_angle(-x, -y)
            assert (a - b) % 2 ** 16 == 2 ** 15, "a sign change must turn ANG by half a cycle"
            assert loop.half_cycle(b) == got, "a sign change moved the Costas angle"


def test_cordic_zero_vector_is_zero():
    assert loop.cordic_angle(0, 0) == 0
    assert loop.phase_disc(loop.cordic_angle(0, 0), 0) == 0
    assert loop.phase_disc(loop.cordic_angle(0, 0), 1) == 0
    # The vectors next to it are iterated as before (within the bound of their magnitude).
    for x, y in ((1, 0), (0, 1), (-1, 0), (0, -1), (1, 1)):
        err = abs(wrap_units(loop.cordic_angle(x, y) - math.atan2(y, x) * UNITS_PER_RAD))
        assert err <= bound(x, y), (x, y)


def test_cordic_axes_and_extremes():
    lim = 2 ** 15
    cases = [(lim - 1, 0), (0, lim - 1), (-lim, 0), (0, -lim), (-lim, -lim), (lim - 1, lim - 1),
             (lim - 1, -lim), (-lim, lim - 1), (1, 0), (0, 1), (-1, -1)]
    for x, y in cases:
        got = loop.cordic_angle(x, y)
        err = abs(wrap_units(got - math.atan2(y, x) * UNITS_PER_RAD))
        assert err <= bound(x, y), (x, y, got)


def test_cordic_matches_vectorized_reference():
    """A NumPy re-statement of the iterations (arrays, explicit modular Z) on 20,000 vectors."""
    rng = np.random.default_rng(13)
    x = rng.integers(-2 ** 15, 2 ** 15, 20000)
    y = rng.integers(-2 ** 15, 2 ** 15, 20000)
    neg = x < 0
    xi = np.where(neg, -x, x) * 4
    yi = np.where(neg, -y, y) * 4
    z = np.where(neg, 2 ** 17, 0).astype(np.int64)
    for i in range(15):
        up = yi >= 0
        step = np.int64(loop.ATAN_TABLE[i])
        xn = np.where(up, xi + (yi >> i), xi - (yi >> i))
        yn = np.where(up, yi - (xi >> i), yi + (xi >> i))
        z = np.where(up, z + step, z - step)
        z = np.mod(z, 2 ** 18)
        xi, yi = xn, yn
        assert np.all(np.abs(xi) < 2 ** 19) and np.all(np.abs(yi) < 2 ** 19)
    z = np.where(z >= 2 ** 17, z - 2 ** 18, z)
    ref = np.where((x == 0) & (y == 0), 0, z >> 2)
    for k in range(0, 20000, 97):
        assert loop.cordic_angle(int(x[k]), int(y[k])) == int(ref[k])
    assert loop.cordic_angle(0, 0) == 0
