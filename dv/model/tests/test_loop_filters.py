"""Carrier predictor, code filter and the host coefficient design of the loop engine, checked from
loop theory rather than from the model's own helpers.

* Coefficient terms T16, T32, T20: against an exact rational evaluation of x M 2^k / 2^S with
  math.floor of a Fraction, for every shift 0..63.
* PLL design (the page's "Coefficient design"): the estimator error matrix F - K H (built here
  from the page's state equations: p advances by w, w by a; the measurement is the mean over the
  period) with the designed gains has the thesis prototype's poles mapped by exp(s Tm), for
  second and third order, one epoch per period and a 20-epoch symbol, over Bp Tm up to 0.3.
* Realized noise bandwidth across the two-boundary delay: a linear floating-point restatement of
  the whole loop (predictor, controller, the replica running the words two epochs after their
  measurement, as the timing contract says) is driven by one unit of measurement noise; the
  replica's mean phase answers with unit sum, and its squared sum over 2 Tm is within 2 % of Bp
  over the supported range Bp Tm <= 0.3 (the two loops that diverged with the earlier
  zero-delay coefficients, third order 15 Hz and second order 12 Hz at 20 ms, among them); the
  earlier design's zero-delay filter on the same delayed loop is unstable there (the check can
  fail).
* FLL design: the first-order pole exp(-4 Bf T), and the second-order error matrix's poles.
* Bit-exact predictor: the model's carrier filter on random inputs against the page's
  equations written out again here in integers.
* Coefficient encoding within half a unit of the mantissa.
"""

import math
import random
from fractions import Fraction

import numpy as np
import pytest

from acg_model import loop


def test_coef_terms_exact():
    rng = random.Random(31)
    for up in (16, 20, 32):
        for _ in range(3000):
            x = rng.randrange(-2 ** 15, 2 ** 15)
            mant = rng.randrange(0, 2 ** 16)
            shift = rng.randrange(0, 64)
            want = math.floor(Fraction(x * mant * 2 ** up, 2 ** shift))
            assert loop.scaled(x, mant, shift, up) == want, (x, mant, shift, up)
    assert loop.scaled(-1, 1, 63, 16) == -1
    assert loop.scaled(1, 1, 63, 16) == 0


def thesis_poles(bn, tm, third):
    """Prototype poles of section 3.4.3 (with the page's pre-warp of Bp), mapped by exp(s Tm)."""
    x = bn * tm
    if third:
        b = bn * (0.997 - 1.586 * x + 1.673 * x * x)
        w0 = b / 0.7845
        s = np.roots([1, 2.4 * w0, 1.1 * w0 ** 2, w0 ** 3])
    else:
        b = bn * (0.984 - 1.861 * x + 2.646 * x * x)
        w0 = b / 0.53
        s = np.roots([1, 1.414 * w0, w0 ** 2])
    return np.sort_complex(np.exp(s * tm))


def error_matrix(gains, length, third):
    """F - K H of a period of `length` epochs: per epoch p += w, w += a; the measurement is the
    mean over the period of the per-epoch mean p + w / 2."""
    n = 3 if third else 2
    f = np.eye(n)
    step = np.eye(n)
    step[0, 1] = 1.0
    if third:
        step[1, 2] = 1.0
    hsum = np.zeros(n)
    for _ in range(length):
        per_epoch = np.zeros(n)
        per_epoch[0] = 1.0
        per_epoch[1] = 0.5
        hsum += per_epoch @ f
        f = step @ f
    h = hsum / length
    k = np.array([gains[loop.K1], gains[loop.K2]] + ([gains[loop.K3]] if third else []))
    return f - np.outer(k, h)


@pytest.mark.parametrize("third", [True, False])
@pytest.mark.parametrize("length", [1, 20])
def test_pll_design_has_prototype_poles(third, length):
    t = 1e-3 if length > 1 else 20e-3
    for x in (0.005, 0.02, 0.1, 0.2, 0.24, 0.3):
        tm = t * length
        bp = x / tm
        gains = loop.design_pll(bp, tm, length, third)
        got = np.sort_complex(np.linalg.eigvals(error_matrix(gains, length, third)))
        want = thesis_poles(bp, tm, third)
        assert np.max(np.abs(got - want)) < 1e-9, (x, got, want)
        assert np.all(np.abs(got) < 1.0)
        assert gains[loop.G] == pytest.approx(1.0 / length)


def delayed_loop_response(gains, n=8000, zero_delay_filter=None):
    """Impulse response, from one unit of measurement noise at epoch 0 to the replica's mean
    phase, of the loop with the update of epoch k acting from epoch k + 2 (floating point, the
    page's equations without the integer formats, true carrier at rest)."""
    k1, k2, k3, g = gains[loop.K1], gains[loop.K2], gains[loop.K3], gains[loop.G]
    p = w = a = 0.0
    phi = 0.0                      # true minus replica phase at the epoch start
    adv = {}                       # replica residual advance of each epoch
    out = []
    for k in range(n):
        y = adv.get(k, 0.0)
        z = phi - y / 2.0 + (1.0 if k == 0 else 0.0)
        out.append(-(phi - y / 2.0))
        if zero_delay_filter is not None:
            adv[k + 2] = zero_delay_filter(z)
        else:
            m = p + (w - y) / 2.0
            p, w = p + w - y, w + a
            nu = z - m
            p, w, a = p + k1 * nu, w + k2 * nu, a + k3 * nu
            p2 = p + w - adv.get(k + 1, 0.0)
            adv[k + 2] = w + a + g * p2
        phi -= y
        if abs(phi) > 1e6:
            break
    return np.array(out)


@pytest.mark.parametrize("third", [True, False])
def test_realized_noise_bandwidth_across_the_delay(third):
    tm = 20e-3
    for x in (0.01, 0.05, 0.1, 0.2, 0.24, 0.3):
        bp = x / tm
        h = delayed_loop_response(loop.design_pll(bp, tm, 1, third), n=20000)
        assert abs(h.sum() - 1.0) < 1e-6, "the replica must follow the carrier at rest"
        assert abs(h[-200:]).max() < 1e-7 * abs(h).max(), "the response must have died out"
        bn = float((h ** 2).sum()) / (2.0 * tm)
        assert abs(bn / bp - 1.0) <= 0.02, (third, x, bn / bp)


def test_zero_delay_filter_diverges_with_the_delay():
    """The earlier design: the thesis's filter with zero-delay coefficients (third order,
    15 Hz at 20 ms, bilinear integrators), its output acting two epochs later."""
    tm = 20e-3
    w0 = 15.0 / 0.7845
    state = {"a": 0.0, "v": 0.0}

    def filt(z):
        a_new = state["a"] + w0 ** 3 * tm * tm * z
        v_new = state["v"] + (state["a"] + a_new) / 2.0 + 1.1 * w0 ** 2 * tm * z
        out = (state["v"] + v_new) / 2.0 + 2.4 * w0 * tm * z
        state.update(a=a_new, v=v_new)
        return out

    h = delayed_loop_response({loop.K1: 0, loop.K2: 0, loop.K3: 0, loop.G: 0}, n=3000,
                              zero_delay_filter=filt)
    assert abs(h[-1]) > 1e3 or len(h) < 3000, "expected a divergent loop"


def test_fll_design_poles():
    for bf, t in ((3.0, 1e-3), (10.0, 1e-3), (50.0, 1e-3)):
        f2 = loop.design_fll(bf, t)[loop.F2]
        assert abs((1.0 - f2) - math.exp(-4.0 * bf * t)) < 1e-12
        d = loop.design_fll(bf, t, second=True)
        f2, f3 = d[loop.F2], d[loop.F3]
        mat = np.array([[1 - f2, 1 + f2 / 2], [-f3, 1 + f3 / 2]])
        wf = bf / 0.53
        want = np.sort_complex(np.exp(np.roots([1, 1.414 * wf, wf * wf]) * t))
        got = np.sort_complex(np.linalg.eigvals(mat))
        assert np.max(np.abs(got - want)) < 1e-9


def reference_carrier_step(st, ep_words, n, th, d, usable, c, pilot, wide, hc):
    """The page's steps 1 to 6 for one measuring epoch with long = 0, written out again."""
    def scale(x, cf, up):
        m, s = cf
        return math.floor(Fraction(x * m * 2 ** up, 2 ** s))

    def sat(x, b):
        return max(-2 ** (b - 1), min(2 ** (b - 1) - 1, x))

    def wrapn(x, b):
        return (x + 2 ** (b - 1)) % 2 ** b - 2 ** (b - 1)

    p, w, a, yp = st["p"], st["w"], st["a"], st["yp"]
    carr, u1 = ep_words
    dd = sat(wrapn(carr - st["bc"] - hc, 32), 24)
    y = dd * n
    ps = wrapn(p, 32)
    m = ps + math.floor((w - y) / 2)
    fpred = w - math.floor(a / 2 ** 17) - math.floor((yp + y) / 2)
    p = (p + w - y) % 2 ** 32
    w = sat(w + math.floor(a / 2 ** 16), 48)
    mh = math.floor((m + 2 ** 15) / 2 ** 16)
    nu = wrapn(th - mh, 16) if pilot else wrapn(th - mh, 15)
    nf = 0
    q = 0
    if usable:
        x = wrapn(d - math.floor((fpred + 2 ** 15) / 2 ** 16), 16)
        q = 1 if x >= 2 ** 14 else (-1 if x < -2 ** 14 else 0)
        nf = x if (pilot or (wide and q != 0 and q == st["q"])) else wrapn(x, 15)
    p = (p + scale(nu, c[loop.K1], 16)) % 2 ** 32
    w = sat(w + scale(nu, c[loop.K2], 16) + scale(nf, c[loop.F2], 16), 48)
    a = sat(a + scale(nu, c[loop.K3], 32) + scale(nf, c[loop.F3], 32), 48)
    v1 = sat(wrapn(u1 - st["bc"] - hc, 32), 24) * n
    p2 = (p + w - v1) % 2 ** 32
    w2 = sat(w + math.floor(a / 2 ** 16), 48)
    pr = wrapn(math.floor((p2 + 2 ** 15) / 2 ** 16), 16)
    pc = pr if pilot else wrapn(pr, 15)
    v = sat(w2 + scale(pc, c[loop.G], 16), 48)
    fc = sat(math.floor(Fraction(sat(math.floor(v / 2 ** 16), 24) * c[loop.W][0],
                                 2 ** c[loop.W][1])), 32)
    return {"p": p, "w": w, "a": a, "yp": y, "q": q, "fc": fc}


def test_predictor_bit_exact_against_restatement():
    rng = random.Random(35)
    for trial in range(400):
        eng = loop.LoopEngine("handset")
        coefs = [(rng.randrange(0, 1 << 16), rng.randrange(10, 40)) for _ in range(10)]
        for k, (m, s) in enumerate(coefs):
            eng.set_coef(0, k, m, s)
        wide = rng.randrange(2)
        eng.set_mode(0, wide)
        pilot = rng.randrange(2)
        hc = rng.randrange(-5000, 5000)
        eng.write_params(2, dict(enable=1, override=0, pilot=pilot, band=0, fe=0, fp=1, fl=2,
                                 lock_sel=0, set_pull=0, set_track=0, set_long=0,
                                 ratio=0, carr_aid=hc & 0xFFFF_FFFF, code_aid=0,
                                 carr_ovr=0, code_ovr=0), {0, 1, 2, 3})
        st = dict(loop.new_state(), valid=1, known=True, bc=rng.randrange(-2 ** 31, 2 ** 31),
                  bk=1 << 28, p=rng.getrandbits(32), w=rng.randrange(-2 ** 40, 2 ** 40),
                  a=rng.randrange(-2 ** 40, 2 ** 40), yp=rng.randrange(-2 ** 40, 2 ** 40),
                  thr=rng.randrange(-2 ** 15, 2 ** 15), rv=1, q=rng.choice([-1, 0, 1]),
                  uc=rng.getrandbits(32), up=rng.randrange(2), uk=0, c=0, s=0, full=0,
                  prev_sym_end=0)
        eng.state[2] = dict(st)
        n = rng.choice([4092, 4093, 81840, 2 ** 22 + 5])
        carr = (st["bc"] + hc + rng.randrange(-2 ** 24, 2 ** 24)) & 0xFFFF_FFFF
        i, q = rng.randrange(-2 ** 20, 2 ** 20), rng.randrange(-2 ** 20, 2 ** 20)
        ep = {"chan": 2, "gen": 0, "band": 0, "epoch_idx": 7, "start_idx": 1000,
              "end_idx": 1000 + n, "flags": 0, "code_chip": 0, "code_frac": 0,
              "carr_phase": 0, "carr_cycles": 0, "code_rate": 1 << 28, "carr_rate": carr,
              "acc_i": [0, i, 0] + [0] * 5, "acc_q": [0, q, 0] + [0] * 5}
        out = eng.process(ep, {"status": loop.LOCK_PESS})
        th = loop.cordic_angle(*loop.norm16(i, q))
        d = loop.wrap(th - st["thr"], 16)
        u1 = st["uc"] if st["up"] else carr
        want = reference_carrier_step(st, (carr, u1), min(n, 2 ** 22 - 1), th, d, True,
                                      coefs, pilot, wide, hc)
        got = eng.state[2]
        for key in ("p", "w", "a", "yp", "q"):
            assert got[key] == want[key], (trial, key, got[key], want[key])
        assert out["trace"]["fc"] == want["fc"], trial
        assert out["update"]["carr_rate"] == (st["bc"] + hc + want["fc"]) % 2 ** 32


def test_coef_encode():
    rng = random.Random(33)
    for _ in range(3000):
        value = 10.0 ** rng.uniform(-12, 4)
        mant, shift = loop.coef_encode(value)
        assert 0 < mant < 2 ** 16 and 0 <= shift < 64
        got = loop.coef_value(mant, shift)
        assert abs(got - value) <= 0.5 * 2.0 ** -shift * (1 + 1e-12), (value, mant, shift)
        if shift < 63:
            assert mant >= 2 ** 15 - 1, (value, mant, shift)
    assert loop.coef_encode(0.0) == (0, 0)
    # The conversion coefficient W = 2^16 / Ns at 4.092 Msps and 1 ms (Ns = 4092).
    assert loop.coef_encode(loop.coef_w(4092)) == (32800, 11)
