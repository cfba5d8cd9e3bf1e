"""Discriminators of the loop engine against floating-point references.

* N16: the result fits 16 bits and the shift is the smallest the definition allows.
* e_p: for 32-bit prompts, h(ANG) (Costas) or ANG (pilot) of the normalized prompt against atan
  or atan2 of the unnormalized prompt. Normalization keeps at least 15 significant bits, so
  for |prompt| >= 2^14 the bound of the CORDIC check (4.8 units of 2^-16 cycle) grows by the
  rounding of the shift, 1 / 2^14 rad (0.64 unit).
* e_f: the difference of the two prompts' angles, against atan2(cross, dot) of the
  unnormalized prompts (the angle between them), within twice that bound; two-quadrant (h)
  for Costas and four-quadrant for pilot or the wide FLL. A data-bit change between the two
  epochs (prompt negated) leaves the two-quadrant e_f within 2 units (ANG of a negated vector
  moves by exactly half a cycle; only the floors of the normalization differ) and turns the
  four-quadrant one by half a cycle.
* The wide FLL's quarter classification qx and the consecutive-quarter rule are in
  test_loop_engine; here the quarter thresholds.
* env: within -3.0 % .. +0.8 % of the magnitude (plus one unit for the floors of M/8 and
  m/2), exact on the axes.
* e_d: against (EE - EL) / (EE + EL) x 2^15 of the envelopes, within 2 units (the shift to 16
  bit operands truncates numerator and denominator by less than one unit each, 2^15/d <= 1);
  the quotient equals a two-bits-per-stage restoring division written out bit by bit.
* DLL slope: on a triangular correlation peak (R(t) = 1 - |t|), with the early and late
  fingers Dc apart, e_d turned into chips with the page's slope g = (2 - Dc) / 2 recovers the
  code error over the linear range |tau| <= Dc/2, at Dc = 1 and Dc = 0.1; the earlier guidance
  (g about Dc / 2) is off by a factor (2 - Dc) / Dc, 19 at Dc = 0.1.
"""

import math
import random

from acg_model import loop

UNITS_PER_RAD = 2 ** 16 / (2 * math.pi)
CORDIC_BOUND = 4.8
NORM_ROUND = 1.0 / 2 ** 14 * UNITS_PER_RAD


def wrap_units(d: float) -> float:
    return (d + 2 ** 15) % 2 ** 16 - 2 ** 15


def rand_vec(rng, lo_bits, hi_bits):
    mag = 2.0 ** rng.uniform(lo_bits, hi_bits)
    ang = rng.uniform(-math.pi, math.pi)
    lim = 2 ** 31 - 1
    return (max(min(int(mag * math.cos(ang)), lim), -lim),
            max(min(int(mag * math.sin(ang)), lim), -lim))


def test_norm16():
    rng = random.Random(21)
    values = [0, 1, -1, 2 ** 15 - 1, -2 ** 15, 2 ** 15, -2 ** 15 - 1, 2 ** 31 - 1, -2 ** 31,
              2 ** 62, -2 ** 62]
    values += [rng.randrange(-2 ** 40, 2 ** 40) for _ in range(400)]
    values += [rng.randrange(-2 ** 16, 2 ** 16) for _ in range(400)]
    for a in values:
        b = rng.choice(values)
        na, nb = loop.norm16(a, b)
        m = max(abs(a), abs(b))
        s = 0
        while (m >> s) >= 2 ** 15:
            s += 1
        assert (na, nb) == (math.floor(a / 2 ** s), math.floor(b / 2 ** s)), (a, b)
        assert -2 ** 15 <= na < 2 ** 15 and -2 ** 15 <= nb < 2 ** 15


def test_phase_disc_vs_float():
    rng = random.Random(22)
    for _ in range(6000):
        i, q = rand_vec(rng, 14, 31)
        if max(abs(i), abs(q)) < 2 ** 14:
            continue
        ip, qp = loop.norm16(i, q)
        th = loop.cordic_angle(ip, qp)
        for pilot in (0, 1):
            got = loop.phase_disc(th, pilot)
            if pilot:
                ref = math.atan2(q, i) * UNITS_PER_RAD
                err = abs(wrap_units(got - ref))
            else:
                ref = math.atan(q / i) * UNITS_PER_RAD if i else math.copysign(2 ** 14, q)
                err = abs((got - ref + 2 ** 14) % 2 ** 15 - 2 ** 14)
                assert -2 ** 14 <= got < 2 ** 14
            assert err <= CORDIC_BOUND + NORM_ROUND, (i, q, pilot, got, ref)


def prompt_angle(i, q):
    return loop.cordic_angle(*loop.norm16(i, q))


def test_freq_disc_vs_float():
    rng = random.Random(23)
    for _ in range(4000):
        i1, q1 = rand_vec(rng, 16, 30)
        mag = math.hypot(i1, q1) * rng.uniform(0.5, 2.0)
        turn = rng.uniform(-0.49, 0.49) * 2 * math.pi
        ang = math.atan2(q1, i1) + turn
        i2, q2 = int(mag * math.cos(ang)), int(mag * math.sin(ang))
        if min(max(abs(i1), abs(q1)), max(abs(i2), abs(q2))) < 2 ** 15:
            continue
        thr, th = prompt_angle(i1, q1), prompt_angle(i2, q2)
        ref = math.atan2(i1 * q2 - i2 * q1, i1 * i2 + q1 * q2) * UNITS_PER_RAD
        for pilot, wide in ((1, 0), (0, 1), (0, 0)):
            d, e_f = loop.freq_disc(th, thr, pilot, wide)
            assert d == loop.wrap(th - thr, 16)
            if pilot or wide:
                err = abs(wrap_units(e_f - ref))
            else:
                err = abs((e_f - ref + 2 ** 14) % 2 ** 15 - 2 ** 14)
                assert -2 ** 14 <= e_f < 2 ** 14
            assert err <= 2 * (CORDIC_BOUND + NORM_ROUND), (i1, q1, i2, q2, pilot, e_f, ref)
        # A data-bit change between the epochs: the two-quadrant FLL keeps its answer.
        th_flip = prompt_angle(-i2, -q2)
        e_flip = loop.freq_disc(th_flip, thr, 0, 0)[1]
        e_same = loop.freq_disc(th, thr, 0, 0)[1]
        assert abs((e_flip - e_same + 2 ** 14) % 2 ** 15 - 2 ** 14) <= 2, (e_flip, e_same)
        turn4 = loop.freq_disc(th_flip, thr, 1, 0)[1] - loop.freq_disc(th, thr, 1, 0)[1]
        assert abs(abs(wrap_units(turn4)) - 2 ** 15) <= 2


def test_freq_disc_pull_in_range():
    """Two-quadrant FLL: +-0.25 cycle per period; four-quadrant (pilot, wide): +-0.5 cycle."""
    thr = prompt_angle(30000, 0)
    for turn in (0.1, 0.2, -0.2, 0.3, -0.3, 0.45, -0.45):
        ang = 2 * math.pi * turn
        th = prompt_angle(int(30000 * math.cos(ang)), int(30000 * math.sin(ang)))
        e4 = loop.freq_disc(th, thr, 1, 0)[1]
        assert e4 == loop.freq_disc(th, thr, 0, 1)[1]
        e2 = loop.freq_disc(th, thr, 0, 0)[1]
        assert abs(e4 / 2 ** 16 - turn) < 1e-3
        folded = turn - round(turn * 2) / 2
        assert abs(e2 / 2 ** 16 - folded) < 1e-3


def test_quarter_thresholds():
    assert [loop.quarter(x) for x in (2 ** 14, 2 ** 14 - 1, -(2 ** 14), -(2 ** 14) - 1, 0,
                                      2 ** 15 - 1, -(2 ** 15))] == [1, 0, 0, -1, 0, 1, -1]


def test_envelope_bounds():
    rng = random.Random(24)
    for _ in range(20000):
        i, q = rand_vec(rng, 4, 31)
        env = loop.envelope(i, q)
        mag = math.hypot(i, q)
        assert mag * (1 - 0.030) - 1 <= env <= mag * (1 + 0.008) + 1, (i, q, env, mag)
    for v in (0, 1, 7, 12345, 2 ** 31 - 1, -(2 ** 31)):
        assert loop.envelope(v, 0) == abs(v) == loop.envelope(0, v)


def restoring_divide(r: int, d: int, bits: int) -> int:
    """Quotient floor(r 2^bits / d) for r <= d < 2^16, two quotient bits per stage: each stage
    tries the multiples 3d, 2d, d of the shifted remainder in turn, as a radix-4 restoring
    divider does."""
    q = 0
    stages = (16 + bits + 1) // 2  # the dividend r 2^bits has at most 16 + bits bits
    total = 2 * stages
    num = r << bits
    rem = 0
    for stage in range(stages):
        shift = total - 2 * (stage + 1)
        rem = (rem << 2) | ((num >> shift) & 3)
        digit = 0
        for m in (3, 2, 1):
            if rem >= m * d:
                digit = m
                break
        rem -= digit * d
        q = (q << 2) | digit
    return q


def test_dll_ratio_vs_float_and_divider():
    rng = random.Random(25)
    for _ in range(20000):
        ee = int(2 ** rng.uniform(0, 33))
        el = int(2 ** rng.uniform(0, 33)) if rng.random() < 0.9 else ee
        e_d = loop.dll_ratio(ee, el)
        ref = (ee - el) / (ee + el) * 2 ** 15 if ee + el else 0.0
        assert abs(e_d - ref) <= 2.0, (ee, el, e_d, ref)
        assert abs(e_d) <= 2 ** 15 - 1
        assert e_d == 0 or (e_d > 0) == (ee > el)
        den = ee + el
        s = max(0, den.bit_length() - 16)
        d, r = den >> s, abs(ee - el) >> s
        if d:
            q = restoring_divide(r, d, 15)
            assert abs(e_d) == min(q, 2 ** 15 - 1), (ee, el)
    assert loop.dll_ratio(0, 0) == 0
    assert loop.dll_ratio(1000, 0) == 2 ** 15 - 1
    assert loop.dll_ratio(0, 1000) == -(2 ** 15 - 1)
    assert loop.dll_ratio(3, 1) == 16384


def test_dll_disc_vs_magnitudes():
    """e_d of the fingers against (|E| - |L|) / (|E| + |L|) with exact magnitudes: the
    envelope's -3.0 % .. +0.8 % error moves the ratio by at most 0.019 (2 x 0.038 / 4)."""
    rng = random.Random(26)
    for _ in range(5000):
        ie, qe = rand_vec(rng, 10, 30)
        il, ql = rand_vec(rng, 10, 30)
        e_d = loop.dll_disc(ie, qe, il, ql)
        me, ml = math.hypot(ie, qe), math.hypot(il, ql)
        ref = (me - ml) / (me + ml)
        assert abs(e_d / 2 ** 15 - ref) <= 0.019 + 2 ** -14, (ie, qe, il, ql, e_d, ref)


def triangle_fingers(tau, spacing, amp=1.0e6):
    """Early and late accumulators on a triangular peak (early at tau + Dc/2 in the page's
    terms: the early finger's code offset is Dc/2 ahead)."""
    early = amp * max(0.0, 1.0 - abs(tau - spacing / 2.0))
    late = amp * max(0.0, 1.0 - abs(tau + spacing / 2.0))
    return int(round(early)), int(round(late))


def test_dll_slope_narrow_and_wide_spacing():
    for spacing in (1.0, 0.1):
        g = loop.dll_slope(spacing)
        assert g == (2.0 - spacing) / 2.0
        for frac in (-0.9, -0.5, -0.1, 0.05, 0.3, 0.7, 0.95):
            tau = frac * spacing / 2.0
            e, l_ = triangle_fingers(tau, spacing)
            e_d = loop.dll_disc(e, 0, l_, 0)
            est = e_d / 2 ** 15 * g
            assert abs(est - tau) <= 2e-4 + 2 * g / 2 ** 15, (spacing, tau, est)
            # The earlier guidance g = Dc / 2 misses by (2 - Dc) / Dc.
            assert abs(e_d / 2 ** 15 * spacing / 2.0 - tau) > 0.1 * abs(tau) or spacing == 1.0
        # The code-loop coefficient follows the slope: D6 = 4 Bc g Sk / 2^15.
        d6 = loop.design_dll(2.0, 1e-3, spacing, 4.092e6)[loop.D6]
        assert abs(d6 - 4 * 2.0 * g * 2 ** 32 / 4.092e6 / 2 ** 15) < 1e-9
