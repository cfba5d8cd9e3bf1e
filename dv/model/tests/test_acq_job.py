"""Jobs end to end: every status of the acquisition unit page from a scenario built for it,
the confirmation dwell's start and replica continuation, the handover start values checked
against the synthetic signal's own code phase, channel allocation, aborts, the start modes,
read errors, refused descriptors and the records a job writes."""

import numpy as np
import pytest
from acq_cases import TEMPLATES, signal_job

from acg_model import acq, acq_dwell, params

S = acq.AcqStatus
W = acq.acq_cfg("wearable")


def _run(x, desc, **kw):
    kw.setdefault("templates", TEMPLATES)
    kw.setdefault("channels", acq.HandoverChannels(pool=0b1110))
    return acq.run_job(x, desc, W, **kw)


def _job_done(res):
    return acq.decode_job_done(res.records[-1])


def test_handed_over():
    x, desc, phase = signal_job(map_dump=1)
    chans = acq.HandoverChannels(pool=0b1110, states={1: params.CHAN_RUNNING})
    res = _run(x, desc, channels=chans)
    assert res.status == S.HANDED_OVER and res.confirmed
    det, conf = res.detection, res.confirmation
    p0, p1 = det.peaks[0], conf.peaks[0]
    assert (p0.g, p0.h, p0.b) == (0, 50, 3) and (p1.g, p1.h, p1.b) == (0, 50, 3)
    ho = res.handover
    assert ho.chan == 2 and res.ho_tried == [2]
    assert res.channels.states[2] == params.CHAN_STARTING and chans.states == {1: 2}
    # Start values: at start_idx the signal's code phase is exactly p_w, a period start
    # plus less than Rc.
    n1 = desc.start_idx + 4 * desc.N * W.T
    wrap = conf.wrap[0]
    assert ho.start["start_idx"] == n1 + 4 * (wrap.m - p1.h + W.T - 1) > n1
    p_w = (ho.start["code_chip"] << 32) | ho.start["code_frac"]
    assert phase(ho.start["start_idx"]) == p_w == wrap.p < 4 * desc.code_rate
    assert ho.start["code_chip"] == 0
    assert {k: ho.start[k] for k in ("sec_idx", "period_idx", "carr_phase")} == \
        {"sec_idx": 0, "period_idx": 0, "carr_phase": 0}
    assert ho.shadow == {"code_rate": desc.code_rate,
                         "carr_rate": (desc.dopp_centre + (3 - W.B // 2) * desc.dopp_step)
                         & 0xFFFF_FFFF, "profile": 2, "tap_spacing": 2}
    code = desc.codes[0]
    assert ho.cfg == {"band": 0, "code_src": 0, "mcode_slot": 0, "code_len": 511,
                      "lfsr_a_len": code.lfsr_a_len, "lfsr_a_taps": code.lfsr_a_taps,
                      "lfsr_a_init": code.lfsr_a_init, "lfsr_a_short": 0,
                      "lfsr_b_len": code.lfsr_b_len, "lfsr_b_taps": code.lfsr_b_taps,
                      "lfsr_b_init": code.lfsr_b_init, "boc_en": 0, "sec_len": 2,
                      "sec_code": 0xAA, "epoch_periods": 3, "loop_closed": 0}
    # Records: the detection's B map records (none from the confirmation), then job-done.
    assert len(res.records) == W.B + 1
    assert all(acq.decode_map_header(r[0])["n0"] == desc.start_idx for r in res.records[:-1])
    jd = _job_done(res)
    assert (jd.status, jd.detected, jd.confirmed, jd.handed_over, jd.ho_chan) == (2, 1, 1, 1, 2)
    assert jd.peaks == det.peaks and jd.floor == det.floor and jd.n0 == desc.start_idx
    assert jd.conf_floor == conf.floor and jd.conf_peak == p1
    assert jd.ho_start == ho.start["start_idx"]
    assert res.beats == [b for r in res.records for b in r]


def test_confirmation_continues_replica():
    x, desc, _ = signal_job(map_dump=1)
    res = _run(x, desc)
    det_dwell = acq.dwell_from_descriptor(desc, W, desc.start_idx)
    conf_dwell = acq.confirmation_dwell(det_dwell, res.detection.rho_end, W)
    NT = desc.N * W.T
    assert conf_dwell.n0 == desc.start_idx + 4 * NT
    assert np.array_equal(acq.replica_bits(conf_dwell, 0, 0, 3000),
                          acq.replica_bits(det_dwell, 0, NT, 3000))
    assert res.confirmation.records == []


def test_done_and_detected():
    x, desc, _ = signal_job(thr=0xFFFF)
    res = _run(x, desc)
    assert res.status == S.DONE and not res.detection.detected and res.confirmation is None
    jd = _job_done(res)
    assert len(jd.peaks) == 8 and jd.detected == 0 and jd.ho_chan == 0xFFFF
    x, desc, _ = signal_job(handover=0)
    res = _run(x, desc)
    assert res.status == S.DETECTED and res.confirmation is None
    assert _job_done(res).detected == 1


def test_not_confirmed():
    x, desc, _ = signal_job()
    n1 = desc.start_idx + 4 * desc.N * W.T
    x[n1:] = np.random.default_rng(3).integers(-3, 4, len(x) - n1)
    res = _run(x, desc)
    assert res.status == S.NOT_CONFIRMED and not res.confirmed and res.handover is None
    jd = _job_done(res)
    assert jd.confirmed == 0 and jd.conf_peak == res.confirmation.peaks[0]
    assert jd.ho_start == 0 and jd.ho_chan == 0xFFFF


def test_no_boundary():
    # code_len 1023 at one chip per correlator sample, N T = 512: rho1 = 600 + 512 chips
    # wraps at m = 934 >= N T; rho 17 gives rho1 = 529 and a boundary at m = 494.
    x, desc, _ = signal_job(code_len=1023, ncoh=8, ncnc=1, rho_chip=600)
    res = _run(x, desc)
    assert res.status == S.NO_BOUNDARY and res.confirmed and not res.confirmation.wrap[0].found
    assert _job_done(res).confirmed == 1
    x, desc, _ = signal_job(code_len=1023, ncoh=8, ncnc=1, rho_chip=17)
    res = _run(x, desc)
    assert res.status == S.HANDED_OVER and res.confirmation.wrap[0].m == 494


def test_channel_allocation():
    x, desc, _ = signal_job()
    res = _run(x, desc, channels=acq.HandoverChannels(pool=[1, 2, 5], refuse={1, 2}))
    assert res.status == S.HANDED_OVER and res.handover.chan == 5 and res.ho_tried == [1, 2, 5]
    states = {0: params.CHAN_STARTING, 1: params.CHAN_RUNNING, 2: params.CHAN_OVERRUN}
    res = _run(x, desc, channels=acq.HandoverChannels(pool=0b111, states=states))
    assert res.handover.chan == 2
    res = _run(x, desc, channels=acq.HandoverChannels(pool=0b11, states=states))
    assert res.status == S.NO_CHANNEL and res.handover is None and res.ho_values is not None
    jd = _job_done(res)
    assert (jd.ho_chan, jd.handed_over, jd.ho_start, jd.confirmed) == (0xFFFF, 0, 0, 1)


def test_ho_cfg_error():
    x, desc, _ = signal_job()
    res = _run(x, desc, templates=acq.default_templates())   # epoch_periods 0
    assert res.status == S.HO_CFG_ERROR and res.handover.chan == 1
    assert res.channels.states[1] == params.CHAN_CFG_ERROR
    jd = _job_done(res)
    assert (jd.ho_chan, jd.handed_over, jd.confirmed) == (1, 0, 1)
    # A memory-code slot that was never loaded.
    x, desc, _ = signal_job()
    mem = acq.SparseMemory()
    chips = acq.load_codes(desc, W)[0]
    mem.write(0x2000, np.packbits(chips, bitorder="little").tobytes())
    desc.codes[0] = acq.CodeDesc.memory(0x2000, 511, mcode_slot=3, templ=2)
    res = _run(x, desc, mem=mem, channels=acq.HandoverChannels(pool=2, mcode_loaded={0, 1}))
    assert res.status == S.HO_CFG_ERROR
    res = _run(x, desc, mem=mem, channels=acq.HandoverChannels(pool=2, mcode_loaded={3}))
    assert res.status == S.HANDED_OVER and res.handover.cfg["code_src"] == 1
    assert res.handover.cfg["mcode_slot"] == 3


def test_aborts():
    x, desc, _ = signal_job(map_dump=1)
    res = _run(x, desc, abort=(desc.start_idx + 300, acq.DWELL_OVERRUN))
    assert res.status == S.OVERRUN and len(res.records) == 1
    jd = _job_done(res)
    assert (jd.peaks, jd.detected, jd.floor) == ([], 0, 0)
    n1 = desc.start_idx + 4 * desc.N * W.T
    res = _run(x, desc, abort=(n1 + 500, acq.DWELL_BAND_STOPPED))
    assert res.status == S.BAND_STOPPED and res.detection.status == acq.DWELL_OK
    jd = _job_done(res)
    assert jd.peaks == [] and jd.detected == 1 and jd.conf_peak is None
    assert len(res.records) == W.B + 1
    # An abort after the last sample of both dwells changes nothing.
    last = n1 + 4 * (desc.N * W.T + W.T - 1) - 1
    res = _run(x, desc, abort=(last + 1, acq.DWELL_OVERRUN))
    assert res.status == S.HANDED_OVER
    res = _run(x, desc, abort=(last, acq.DWELL_OVERRUN))
    assert res.status == S.OVERRUN
    # An abort named for the confirmation leaves the detection dwell alone.
    res = _run(x, desc, abort=(desc.start_idx + 300, acq.DWELL_OVERRUN, "confirmation"))
    assert res.status == S.OVERRUN and res.detection.status == acq.DWELL_OK
    assert _job_done(res).detected == 1


def test_bypass_abort_keeps_completed_intervals():
    x, desc, _ = signal_job(handover=0, bypass=1, ncoh=2, ncnc=4)
    full = _run(x, desc)
    assert full.status == S.DONE and len(full.records) == 4 * W.B + 1
    assert _job_done(full).peaks == []
    # Interval q needs band samples up to n0 + 4 ((q + 1) ncoh T + T - 1) - 1.
    cut = desc.start_idx + 4 * (2 * 2 * W.T + W.T - 1)
    res = _run(x, desc, abort=(cut, acq.DWELL_OVERRUN))
    assert res.status == S.OVERRUN and res.records[:-1] == full.records[:2 * W.B]
    res = _run(x, desc, abort=(cut - 1, acq.DWELL_OVERRUN))
    assert res.records[:-1] == full.records[:W.B]


def test_start_modes():
    x, desc, _ = signal_job(handover=0)
    ref = _run(x, desc)
    desc.start_mode = 1
    desc.start_idx = 77
    res = _run(x, desc, wr_idx=200 + 77)
    assert res.records == ref.records and res.n0 == 200
    res = _run(x, desc, wr_idx=76)
    assert res.status == S.START_INVALID
    assert _job_done(res) == acq.JobDone(tag=desc.tag, status=S.START_INVALID)


def test_read_error_and_refusal():
    x, desc, _ = signal_job()
    mem = acq.SparseMemory()
    mem.add_error(0x3000, 0x3010, resp=3)
    desc.codes[0] = acq.CodeDesc.memory(0x2FE0, 511)   # 64 bytes, the last 32 erroring
    res = _run(x, desc, mem=mem)
    assert res.status == S.READ_ERROR and res.read_error.resp == 3
    assert _job_done(res) == acq.JobDone(tag=desc.tag, status=S.READ_ERROR, n0=desc.start_idx)
    desc.rate = 3
    res = _run(x, desc)
    assert res.refused and res.status == S.BAD_RATE and len(res.records) == 1
    assert _job_done(res) == acq.JobDone(tag=desc.tag, status=S.BAD_RATE)


def test_detection_rule_edges():
    peak = [acq.Peak(0, 0, 0, 5)]
    assert acq_dwell.detects(peak, 16, 5)          # 16 * 5 >= 5 * 16
    assert not acq_dwell.detects(peak, 16, 6)
    assert not acq_dwell.detects([], 0, 0)


@pytest.mark.parametrize("offset,found", [(0, True), (1, False)])
def test_boundary_range_edge(offset, found):
    # The wrap of the replica falls at m = N T - 1 (found) or at m = N T (outside the range).
    x, desc, _ = signal_job(code_len=1023, ncoh=4, ncnc=1)
    dwell = acq.dwell_from_descriptor(desc, W, 0)
    NT = 4 * W.T   # above H = 128
    rc = 4 * desc.code_rate
    dwell.rho = [(1023 << 32) - (NT - 1 + offset) * rc]
    wrap = acq.replica_wrap(dwell, W, 0)
    assert wrap.found == found
    if found:
        assert (wrap.m, wrap.p) == (NT - 1, 0)


@pytest.mark.parametrize("dh,db,confirmed", [(2, 0, True), (-2, 1, True), (3, 0, False),
                                             (0, 2, False), (-3, -1, False)])
def test_confirmation_tolerance(dh, db, confirmed):
    # The signal moves by dh hypotheses and db bins from the confirmation's first sample on.
    x, desc, _ = signal_job(h0=50, b0=1, seed=4)
    x2, _, _ = signal_job(h0=50 + dh, b0=1 + db, seed=4)
    n1 = desc.start_idx + 4 * desc.N * W.T
    x[n1:] = x2[n1:]
    res = _run(x, desc)
    p0, p1 = res.detection.peaks[0], res.confirmation.peaks[0]
    assert (p0.h, p0.b, p1.h, p1.b) == (50, 1, 50 + dh, 1 + db)
    assert res.confirmed == confirmed
    assert res.status == (S.HANDED_OVER if confirmed else S.NOT_CONFIRMED)
