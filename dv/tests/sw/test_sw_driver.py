"""The C driver's computations against the reference model, which implements the same pages
independently: the loop coefficient design and its (M, S) encoding (tracking-loop unit page,
"Coefficient sets and design"; acg_model.loop), the acquisition descriptor's layout and the
job-done record's decoding (formats page; acg_model.acq_desc, acq_records), and the code
phase of a hypothesis, a bin's carrier word and the prompt-tap reference (acquisition unit
page, "Hypothesis index", "Mixer"; architecture page, "Delay line and finger functions")
against Python integer arithmetic of the same formulas."""

from __future__ import annotations

import ctypes as C
import random

import pytest

from acg_model import acq_desc as mdesc
from acg_model import acq_records as mrec
from acg_model import loop as lm
from fw import acg_lib as L
from fw.driver_host import acq_desc_struct

DESC_BYTES = 128

# (bp, third, bf, fll_second, bc, bc_second, t, length, fs, spacing): the recommended profiles
# of the unit page, the top-level tests' sets and the edges of the supported ranges.
DESIGNS = [
    (10.0, False, 3.0, False, 2.0, False, 1e-3, 1, 4.092e6, 1.0),
    (15.0, True, 0.0, False, 2.0, False, 1e-3, 1, 4.092e6, 1.0),
    (10.0, True, 0.0, False, 1.0, False, 1e-3, 20, 4.092e6, 1.0),
    (250.0, True, 60.0, False, 40.0, False, 255 / 1.023e6, 1, 4.092e6, 1.0),
    (150.0, True, 0.0, False, 10.0, False, 255 / 1.023e6, 1, 4.092e6, 1.0),
    (40.0, True, 0.0, False, 10.0, False, 255 / 1.023e6, 20, 4.092e6, 1.0),
    (15.0, True, 5.0, True, 1.0, True, 20e-3, 1, 20.46e6, 0.5),
    (12.0, False, 0.0, False, 0.5, True, 20e-3, 1, 2.046e6, 0.25),
    (7.5, False, 0.0, False, 1.0, False, 1e-3, 10, 8.184e6, 1.0),
    (3.0, True, 2.5, True, 0.2, True, 4e-3, 5, 4.092e6, 1.0),
]


def design(d):
    bp, third, bf, fll2, bc, bc2, t, length, fs, spacing = d
    return L.LoopDesign(bp=bp, third=int(third), bf=bf, fll_second=int(fll2), bc=bc,
                        bc_second=int(bc2), t=t, length=length, fs_hz=fs, spacing=spacing)


def model_values(d):
    bp, third, bf, fll2, bc, bc2, t, length, fs, spacing = d
    return lm.profile_values(bp=bp, t=t, ns=t * fs, fs_hz=fs, bc=bc, spacing=spacing,
                             third=third, bf=bf, fll_second=fll2, length=length,
                             bc_second=bc2)


@pytest.mark.parametrize("d", DESIGNS)
def test_design_values(lib, d):
    got = (C.c_double * 10)()
    assert lib.acg_design_values(C.byref(design(d)), got) == 0
    want = model_values(d)
    for k in range(10):
        w = want.get(k, 0.0)
        assert got[k] == pytest.approx(w, rel=1e-9, abs=1e-12), f"coefficient {k}: {got[k]} " \
            f"against the model's {w}"


@pytest.mark.parametrize("d", DESIGNS)
def test_design_set_encoded(lib, d):
    coefs = (L.Coef * 10)()
    assert lib.acg_design_set(C.byref(design(d)), coefs) == 0
    want = lm.coef_set(model_values(d))
    assert [(c.mant, c.shift) for c in coefs] == [tuple(w) for w in want]


def test_coef_encode(lib):
    rng = random.Random(5)
    values = [0.0, 1.0, 0.5, 65535.0, 65535.4, 1e-15, 2.0 ** -63, 3.0e-3]
    values += [rng.uniform(0, 2) * 10 ** rng.uniform(-12, 4) for _ in range(2000)]
    for v in values:
        coef = L.Coef()
        assert lib.acg_coef_encode(v, C.byref(coef)) == 0, v
        assert (coef.mant, coef.shift) == lm.coef_encode(v), v
    assert lib.acg_coef_encode(-1.0, C.byref(L.Coef())) == -4
    assert lib.acg_coef_encode(70000.0, C.byref(L.Coef())) == -4


def random_desc(rng) -> mdesc.Descriptor:
    codes = []
    for _ in range(4):
        if rng.random() < 0.5:
            codes.append(mdesc.CodeDesc(code_src=1, boc_en=rng.getrandbits(1),
                                        templ=rng.getrandbits(2), mcode_slot=rng.getrandbits(5),
                                        code_len=rng.randrange(32, 1 << 14),
                                        mcode_addr=rng.getrandbits(36) << 4))
        else:
            codes.append(mdesc.CodeDesc(
                code_src=0, boc_en=rng.getrandbits(1), templ=rng.getrandbits(2),
                mcode_slot=rng.getrandbits(5), code_len=rng.randrange(32, 1 << 14),
                lfsr_a_len=rng.randrange(2, 15), lfsr_a_taps=rng.getrandbits(14),
                lfsr_a_init=rng.getrandbits(14), lfsr_a_short=rng.getrandbits(14),
                lfsr_b_len=rng.randrange(2, 15), lfsr_b_taps=rng.getrandbits(14),
                lfsr_b_init=rng.getrandbits(14)))
    return mdesc.Descriptor(
        tag=rng.getrandbits(8), prio=rng.getrandbits(3), band=rng.getrandbits(1),
        rate=rng.randrange(3), groups=rng.randrange(3), map_dump=rng.getrandbits(1),
        bypass=rng.getrandbits(1), handover=rng.getrandbits(1), start_mode=rng.getrandbits(1),
        map_shift=rng.getrandbits(5), ncoh=rng.getrandbits(16), ncnc=rng.getrandbits(16),
        phase_count=rng.getrandbits(16), thr=rng.getrandbits(16), qthr=rng.getrandbits(16),
        start_idx=rng.getrandbits(48), dopp_centre=rng.randrange(-(1 << 31), 1 << 31),
        dopp_step=rng.randrange(-(1 << 31), 1 << 31), code_rate=rng.getrandbits(32),
        rho_chip=rng.getrandbits(14), rho_frac=rng.getrandbits(32), codes=codes)


def test_descriptor_layout(lib):
    rng = random.Random(11)
    for _ in range(300):
        desc = random_desc(rng)
        buf = (C.c_uint8 * DESC_BYTES)()
        lib.acg_acq_desc_pack(C.byref(acq_desc_struct(desc)), buf)
        assert bytes(buf) == mdesc.encode_descriptor(desc)


def test_job_done_decode(lib):
    rng = random.Random(13)
    for _ in range(300):
        beats = [rng.getrandbits(128) for _ in range(11)]
        beats[0] = (beats[0] & ~0xFF) | 0x04  # RecJobDone
        data = b"".join(b.to_bytes(16, "little") for b in beats)
        out = L.JobDone()
        assert lib.acg_job_done_decode((C.c_uint8 * 176).from_buffer_copy(data), 176,
                                       C.byref(out)) == 0
        want = mrec.decode_job_done(beats)
        for f in ("tag", "status", "ho_chan", "detected", "confirmed", "handed_over", "n0",
                  "floor", "mac_cycles", "job_cycles", "conf_floor", "ho_start"):
            assert getattr(out, f) == getattr(want, f), f
        assert out.peaks == (beats[0] >> 24) & 0xFF
        for k, peak in enumerate(want.peaks):
            assert (out.peak[k].hyp, out.peak[k].bin, out.peak[k].code,
                    out.peak[k].amplitude) == (peak.h, peak.b, peak.g, peak.amp)
    bad = (C.c_uint8 * 176)()
    assert lib.acg_job_done_decode(bad, 176, C.byref(L.JobDone())) == -4


def test_code_phase_and_prompt(lib):
    """code phase(n) = (rho + (n - n0 + A (h - T + 1)) code_rate) mod (code_len 2^32); the
    earliest tap leads tap j by j S samples of the code rate."""
    rng = random.Random(17)
    for _ in range(2000):
        code_len = rng.randrange(32, 1 << 14)
        period = code_len << 32
        desc = mdesc.Descriptor(rate=rng.randrange(3), code_rate=rng.randrange(1, 0xA000_0000),
                                rho_chip=rng.randrange(code_len), rho_frac=rng.getrandbits(32),
                                dopp_centre=rng.randrange(-(1 << 31), 1 << 31),
                                dopp_step=rng.randrange(-(1 << 27), 1 << 27),
                                codes=[mdesc.CodeDesc.lfsr({"code_len": code_len,
                                                            "lfsr_a_len": 10, "lfsr_b_len": 10,
                                                            "lfsr_a_taps": 0, "lfsr_b_taps": 0,
                                                            "lfsr_a_init": 0, "lfsr_b_init": 0,
                                                            "lfsr_a_short": 0})] * 4)
        taps = rng.choice((64, 128))
        n0 = rng.getrandbits(40)
        n = n0 + rng.randrange(-5000, 1 << 30)
        hyp = rng.randrange(0, 2048)
        c = acq_desc_struct(desc)
        got = lib.acg_acq_code_phase(C.byref(c), 0, taps, n0, hyp, n)
        rho = ((desc.rho_chip << 32) | desc.rho_frac) % period
        want = (rho + (n - n0 + desc.A * (hyp - taps + 1)) * desc.code_rate) % period
        assert got == want
        bins = rng.choice((4, 8))
        b = rng.randrange(bins)
        assert lib.acg_acq_bin_rate(C.byref(c), bins, b) == \
            (desc.dopp_centre + (b - bins // 2) * desc.dopp_step) % (1 << 32)
        tap, spacing = rng.randrange(16), rng.randrange(4)
        phase = rng.randrange(period)
        lead = tap * (spacing + 1) * desc.code_rate
        tap0 = lib.acg_phase_from_prompt(phase, desc.code_rate, tap, spacing, code_len)
        assert tap0 == (phase + lead) % period
        assert lib.acg_phase_to_prompt(tap0, desc.code_rate, tap, spacing, code_len) == phase
