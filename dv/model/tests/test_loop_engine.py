"""Per-epoch rules of the loop engine model, worked from the unit page with small numbers.

Coefficients are zero but for the one a check needs, so each expected value is written out by
hand from the page's equations. Covered:

* initialization epochs (first epoch, RESET, enable 0, override 1, shadow_host, late_update, the
  lock unit's fll_corr): the re-base takes the host aiding out of the words, so the update of
  the re-base and of the next epoch reproduce the words the channel ran with, never the words
  plus the aiding (the earlier design counted the aiding twice: +50 Hz became +100 Hz);
* the false-lock correction moves the base by carr_corr;
* a signed aiding ratio (spectrally inverted front end): the code aiding has the sign of R;
* the zero prompt has no angle: no phase or frequency error and no change of the words;
* parameter switches at the next host commit and at epoch E (E passed, E across the wrap),
  deferred writes adding groups, READ_PENDING, LOOP_SWITCHES;
* the profile from the lock state (lock_sel, false_lock, bit_sync);
* the long coherent integration over the lock unit's symbols: entry in the middle of a symbol,
  sums, hold epochs with hold updates, records 0 in hold epochs, the symbol mean;
* the wide FLL's consecutive-quarter rule: a data-bit half-cycle turn read data-safe, a true
  turn beyond a quarter cycle read four-quadrant from its second period;
* the FLL reference (partial epochs, hold epochs), the controller's u1, update rules (override,
  hold, enable 0, overrun, target modulo 2^32, generation), record lock fields, the code
  filter, the register window (map, masks, refusals, READ, readback layout, counters).
"""

import pytest

from acg_model import loop, params

NF = 8
HC50 = 52480            # +50 Hz at 4.092 Msps: 50 x 2^32 / 4.092e6, rounded
BASE = 0x0100_0000
CODE = 0x4000_1234


def epoch(idx, ip=30000, qp=0, *, chan=3, code_rate=CODE, carr_rate=BASE, flags=0, n=4092,
          early=(0, 0), late=(0, 0), gen=5):
    acc_i = [11 * f for f in range(NF)]
    acc_q = [-7 * f for f in range(NF)]
    acc_i[1], acc_q[1] = ip, qp
    acc_i[0], acc_q[0] = early
    acc_i[2], acc_q[2] = late
    return {"chan": chan, "gen": gen, "band": 1, "epoch_idx": idx & 0xFFFF_FFFF,
            "start_idx": n * idx, "end_idx": n * idx + n, "flags": flags, "code_chip": 5,
            "code_frac": 6, "carr_phase": 7, "carr_cycles": 8, "code_rate": code_rate,
            "carr_rate": carr_rate & 0xFFFF_FFFF, "acc_i": acc_i, "acc_q": acc_q}


def lock(status=loop.LOCK_PESS, **fields):
    return dict(loop.zero_lock(), status=status, **fields)


def engine(coefs=None, modes=None, cfg="handset", **prm):
    """Sets 0 (pull), 1 (track), 2 (long) with the given coefficients {k: (M, S)} in every set;
    channel 3 with every group written."""
    eng = loop.LoopEngine(cfg)
    for s in range(eng.loop_sets):
        for k, (m, sh) in (coefs or {}).items():
            eng.set_coef(s, k, m, sh)
    for s, mode in (modes or {}).items():
        eng.set_mode(s, mode)
    values = dict(enable=1, override=0, pilot=0, band=1, fe=0, fp=1, fl=2, lock_sel=0,
                  set_pull=0, set_track=1, set_long=2, ratio=0, carr_aid=0, code_aid=0,
                  carr_ovr=0, code_ovr=0)
    values.update(prm)
    eng.write_params(3, values, {0, 1, 2, 3})
    return eng


def carr(out):
    return out["update"]["carr_rate"]


# ---- initialization and aiding ------------------------------------------------------------------

@pytest.mark.parametrize("cause", ["idx0", "reset", "enable", "override", "shadow_host",
                                   "late_update"])
def test_rebase_takes_the_aiding_out(cause):
    # W converts the commanded advance into words; every other coefficient 0: a measuring epoch
    # at zero phase error with the words it ran with commands the same words again.
    # The override words hold the running words (an override that keeps the frequency).
    running = BASE + HC50            # the words already hold the aiding
    eng = engine({loop.W: (32800, 11), loop.G: (1, 0)}, carr_aid=HC50,
                 code_aid=-300 & 0xFFFF_FFFF, ratio=loop.RATIO_L1, carr_ovr=running,
                 code_ovr=CODE)
    out = eng.process(epoch(0, carr_rate=running), lock())
    assert out["trace"]["init"] and carr(out) == running and out["update"]["code_rate"] == CODE
    assert eng.state[3]["bc"] == BASE
    out = eng.process(epoch(1, carr_rate=running), lock())
    assert not out["trace"]["init"] and carr(out) == running
    idx, flags = 2, 0
    if cause == "idx0":
        idx = 0
    elif cause == "reset":
        eng.reset_state(3)
    elif cause == "enable":
        eng.write_params(3, {"enable": 0}, {0})
    elif cause == "override":
        eng.write_params(3, {"override": 1}, {0})
    elif cause == "shadow_host":
        flags = params.FLAG_SHADOW_HOST
    else:
        flags = params.FLAG_LATE_UPDATE
    out = eng.process(epoch(idx, carr_rate=running, flags=flags), lock())
    assert out["trace"]["init"]
    assert eng.state[3]["bc"] == BASE, "the re-base must take HC out of the words"
    assert eng.state[3]["bk"] == CODE + 300 - ((HC50 * loop.RATIO_L1) >> 24)
    if cause == "enable":
        assert out["update"] is None
        eng.write_params(3, {"enable": 1}, {0})
    elif cause == "override":
        assert out["update"]["carr_rate"] == running
        eng.write_params(3, {"override": 0}, {0})
    else:
        assert carr(out) == running and out["update"]["code_rate"] == CODE
    out = eng.process(epoch(idx + 1, carr_rate=running), lock())
    assert carr(out) == running, "a re-base must not count the aiding twice"
    assert out["update"]["code_rate"] == CODE


def test_false_lock_correction_moves_the_base():
    eng = engine({loop.W: (32800, 11)}, carr_aid=HC50)
    eng.process(epoch(0, carr_rate=BASE + HC50), lock())
    corr = -104960                     # -100 Hz
    out = eng.process(epoch(1, carr_rate=BASE + HC50),
                      lock(fll_corr=1, carr_corr=corr & 0xFFFF_FFFF))
    assert out["trace"]["init"]
    assert eng.state[3]["bc"] == BASE + corr
    assert carr(out) == BASE + HC50 + corr
    assert out["record"]["lock"]["fll_corr"] == 1
    assert out["record"]["lock"]["carr_corr"] == corr & 0xFFFF_FFFF
    # Applied only by a running loop: enable 0 or override 1 record it as not applied.
    for change in ({"enable": 0}, {"override": 1}):
        eng2 = engine(carr_aid=HC50, **change)
        rec = eng2.process(epoch(0), lock(fll_corr=1, carr_corr=5))["record"]
        assert rec["lock"]["fll_corr"] == 0 and rec["lock"]["carr_corr"] == 5


@pytest.mark.parametrize("ratio", [loop.RATIO_L1, -loop.RATIO_L1])
def test_signed_aiding_ratio(ratio):
    # A phase error commands a carrier change FC; the code follows with KA of the sign of R.
    # K1 = 1 takes the whole innovation into p, G = 1 cancels it, W = 1: FC = nu.
    eng = engine({loop.W: (1, 0), loop.G: (1, 0), loop.K1: (1, 0)}, ratio=ratio & 0xFFFFF)
    eng.process(epoch(0, carr_rate=BASE), lock())
    # 0.1 cycle phase error.
    out = eng.process(epoch(1, 24270, 17634, carr_rate=BASE), lock())
    fc = out["trace"]["fc"]
    assert fc == out["trace"]["nu"] and abs(fc - 6554) < 8
    ka = (fc * ratio) >> 24
    assert out["update"]["code_rate"] == CODE + ka
    assert (ka > 0) == (ratio > 0) and ka != 0


def test_zero_prompt_has_no_angle():
    eng = engine({loop.W: (32800, 11), loop.G: (1, 0), loop.K1: (1, 0), loop.K2: (1, 2),
                  loop.F2: (1, 2)})
    eng.process(epoch(0, 0, 0), lock())
    for e in range(1, 4):
        out = eng.process(epoch(e, 0, 0), lock())
        tr = out["trace"]
        assert tr["th"] == 0 and tr["e_p"] == 0 and tr["e_f"] == 0 and tr["nu"] == 0
        assert carr(out) == BASE, "a zero vector must not move the carrier"
        assert out["record"]["pll_disc"] == 0 and out["record"]["fll_disc"] == 0


# ---- parameter switches -------------------------------------------------------------------

def test_switch_at_next_host_commit():
    eng = engine({loop.W: (32800, 11)})
    eng.process(epoch(0), lock())
    eng.write_params(3, {"carr_aid": HC50}, {loop.GROUP_AID}, loop.TIMING_COMMIT)
    out = eng.process(epoch(1), lock())
    assert carr(out) == BASE and eng.params[3]["carr_aid"] == 0 and eng.switches == 0
    out = eng.process(epoch(2, carr_rate=BASE + HC50, flags=params.FLAG_SHADOW_HOST), lock())
    assert out["trace"]["switched"] and out["trace"]["init"]
    assert eng.params[3]["carr_aid"] == HC50 and eng.pending[3] is None and eng.switches == 1
    assert eng.state[3]["bc"] == BASE and carr(out) == BASE + HC50
    # A START (epoch_idx 0) is a commit too.
    eng.write_params(3, {"carr_aid": 0}, {loop.GROUP_AID}, loop.TIMING_COMMIT)
    eng.process(epoch(0, carr_rate=BASE), lock())
    assert eng.params[3]["carr_aid"] == 0 and eng.switches == 2


@pytest.mark.parametrize("at, first_new", [(10, 10), (5, 9), (0xFFFF_FFFE, 9)])
def test_switch_at_epoch(at, first_new):
    eng = engine()
    eng.process(epoch(0), lock())
    for e in range(1, 9):
        eng.process(epoch(e), lock())
    eng.write_params(3, {"pilot": 1, "enable": 1, "override": 0, "band": 1, "fe": 0, "fp": 1,
                         "fl": 2, "lock_sel": 0}, {loop.GROUP_CTRL}, loop.TIMING_EPOCH, at)
    for e in range(9, 12):
        out = eng.process(epoch(e), lock())
        assert eng.params[3]["pilot"] == int(e >= first_new), e
        assert out["trace"].get("switched", False) == (e == first_new)
    # An E across the 32-bit wrap: epoch 1 is 3 after 2^32 - 2.
    eng.write_params(3, {"ratio": 7}, {loop.GROUP_PROF}, loop.TIMING_EPOCH, 0xFFFF_FFFE)
    eng.process(epoch(1), lock())
    assert eng.params[3]["ratio"] == 7


def test_deferred_writes_accumulate_and_read_pending():
    eng = engine()
    regs = loop.LoopRegs(eng)
    prm = dict(eng.params[3], carr_aid=111, code_aid=222, carr_ovr=333, code_ovr=444)
    for off, word in loop.staging_words(prm).items():
        regs.access(off, True, word)
    regs.access(loop.REG_STG_AT_EPOCH, True, 50)
    regs.access(loop.REG_LOOP_CMD, True, loop.cmd_word(loop.CMD_WRITE, 3, (2,), loop.TIMING_EPOCH))
    regs.access(loop.REG_STG_CARR_AID, True, 999)
    regs.access(loop.REG_LOOP_CMD, True, loop.cmd_word(loop.CMD_WRITE, 3, (2, 3),
                                                       loop.TIMING_COMMIT))
    pend = eng.pending[3]
    assert pend["timing"] == loop.TIMING_COMMIT and set(pend["groups"]) == {2, 3}
    assert pend["groups"][2]["carr_aid"] == 999 and pend["groups"][3]["code_ovr"] == 444
    # A WRITE now leaves the pending set alone.
    regs.access(loop.REG_LOOP_CMD, True, loop.cmd_word(loop.CMD_WRITE, 3, (2,)))
    assert eng.params[3]["carr_aid"] == 999 and eng.pending[3] is pend
    # READ_PENDING: the pending groups' staging registers only.
    for off in loop.STAGING:
        regs.access(off, True, 0)
    regs.access(loop.REG_LOOP_CMD, True, loop.cmd_word(loop.CMD_READ_PENDING, 3))
    assert regs.access(loop.REG_STG_CARR_AID, False)[0] == 999
    assert regs.access(loop.REG_STG_CODE_OVR, False)[0] == 444
    assert regs.access(loop.REG_STG_SETS, False)[0] == 0
    regs.access(loop.REG_LOOP_CMD, True, loop.cmd_word(loop.CMD_READ, 3))
    rb0 = regs.access(loop.REG_LOOP_RB, False)[0]
    assert isinstance(rb0, tuple), "no epoch has written the state: only some bits are known"
    assert rb0[1] == 0x701 and (rb0[0] >> 8) & 1 == 1 and (rb0[0] >> 9) & 3 == 1
    assert regs.access(loop.REG_LOOP_RB + 4, False)[0] is None


# ---- profiles, long integration, FLL rule --------------------------------------------------------

def test_profile_from_lock_state():
    eng = engine()
    cases = [(0, "pull"), (loop.LOCK_OPT, "pull"), (loop.LOCK_PESS, "track"),
             (loop.LOCK_PESS | loop.LOCK_BIT_SYNC, "long"),
             (loop.LOCK_PESS | loop.LOCK_FALSE, "pull"),
             (loop.LOCK_PESS | loop.LOCK_BIT_SYNC | loop.LOCK_FALSE, "pull")]
    for e, (status, want) in enumerate(cases):
        assert eng.process(epoch(e), lock(status))["trace"]["profile"] == want
    eng.write_params(3, {"lock_sel": 1}, {0})
    assert eng.process(epoch(9), lock(loop.LOCK_OPT))["trace"]["profile"] == "track"
    assert eng.process(epoch(10), lock(loop.LOCK_PESS))["trace"]["profile"] == "pull"


def test_long_integration_over_symbols():
    # Set 2 (long) sums over symbols of four epochs; Q = 1/4; W and G for the controller.
    eng = engine({loop.W: (32800, 11), loop.G: (1, 2), loop.Q: (1, 2)},
                 modes={2: loop.MODE_COH_SYM})
    long_lock = loop.LOCK_PESS | loop.LOCK_BIT_SYNC
    eng.process(epoch(0), lock())
    last = carr(eng.process(epoch(1), lock()))
    # Entry in the middle of a symbol: ends at epochs 3, 7, 11.
    outs = {}
    for e in range(2, 12):
        outs[e] = eng.process(epoch(e, 20000 + 100 * e, 3000), lock(long_lock,
                                                                  sym_end=int(e % 4 == 3)))
        if e == 7:
            at7 = dict(eng.state[3])
    for e in (2, 3):                                    # the first, partial symbol: hold
        tr = outs[e]["trace"]
        assert tr["long"] and tr["hold"] and tr["full"] == 0
        assert outs[e]["update"]["carr_rate"] == last
        assert outs[e]["record"]["pll_disc"] == 0 and outs[e]["record"]["dll_disc"] == 0
    for e in (4, 5, 6):
        assert outs[e]["trace"]["hold"] and outs[e]["trace"]["full"] == 1
        assert outs[e]["update"]["carr_rate"] == last
    tr = outs[7]["trace"]
    assert tr["meas"] and not tr["hold"]
    ip = sum(20000 + 100 * e for e in range(4, 8))
    assert tr["th"] == loop.cordic_angle(*loop.norm16(ip, 4 * 3000))
    assert at7["sums"][2] == ip and at7["sums"][3] == 12000
    assert outs[7]["record"]["pll_disc"] == loop.half_cycle(tr["th"]) & 0xFFFF_FFFF
    # The symbol mean of the predictions: s over four epochs times Q.
    assert tr["mh"] == (loop.sat(at7["s"] >> 16, 24) * 1) >> 2
    new_words = carr(outs[7])
    for e in (8, 9, 10):
        assert outs[e]["update"]["carr_rate"] == new_words   # hold updates: the last words
    assert outs[11]["trace"]["meas"]
    assert eng.updates == 12


def test_wide_fll_consecutive_quarter_rule():
    import math
    eng = engine({loop.W: (32800, 11)}, modes={0: loop.MODE_FLL_WIDE})
    pull = 0                                             # no lock: the pull-in set 0
    angle = 0.0
    # Epochs 0..3 at rest; a data-bit change at epoch 4 (half a cycle, once); then a true turn
    # of 0.35 cycle per epoch from epoch 7 on.
    turns = [0, 0, 0, 0, 0.5, 0, 0, 0.35, 0.35, 0.35, 0.35]
    nfs, qxs = [], []
    for e, turn in enumerate(turns):
        angle += turn
        ip = int(round(30000 * math.cos(2 * math.pi * angle)))
        qp = int(round(30000 * math.sin(2 * math.pi * angle)))
        tr = eng.process(epoch(e, ip, qp), lock(pull))["trace"]
        nfs.append(tr.get("nf"))
        qxs.append(tr.get("qx"))
    quarter = 2 ** 14
    # The half-cycle turn: |x| beyond a quarter once, read two-quadrant (near 0).
    assert abs(qxs[4]) == 1 and abs(nfs[4]) < 8
    # The true turn: the first period read two-quadrant (-0.15), from the second one on as is.
    assert qxs[7] == 1 and nfs[7] < 0
    for e in (8, 9, 10):
        assert qxs[e] == 1 and nfs[e] > quarter, (e, nfs[e])
    # Without fll_wide every turn is read two-quadrant.
    eng.set_mode(0, 0)
    tr = eng.process(epoch(11, -int(30000 * math.cos(2 * math.pi * (angle + 0.35))),
                           -int(30000 * math.sin(2 * math.pi * (angle + 0.35)))), lock(pull))
    assert abs(tr["trace"]["nf"]) < quarter


# ---- reference, updates, records, code filter ----------------------------------------------------

def test_fll_reference_rules():
    eng = engine()
    eng.process(epoch(0, 30000, 0, flags=params.FLAG_PARTIAL), lock())
    assert eng.state[3]["rv"] == 0
    out = eng.process(epoch(1, 21213, 21213), lock())
    assert out["trace"]["e_f"] == 0 and not out["trace"]["usable"]
    out = eng.process(epoch(2, 30000, 0), lock())
    assert out["trace"]["usable"] and abs(out["trace"]["e_f"] + 2 ** 13) <= 6
    # A RESET: the next epoch is an initialization epoch, which measures no frequency.
    eng.reset_state(3)
    out = eng.process(epoch(3, 0, 30000), lock())
    assert out["trace"]["init"] and out["trace"]["e_f"] == 0
    assert eng.state[3]["thr"] == out["trace"]["th"] and eng.state[3]["rv"] == 1


def test_update_rules():
    eng = engine({loop.W: (32800, 11)}, carr_ovr=0x1111, code_ovr=0x2222)
    assert eng.process(epoch(0, flags=params.FLAG_OVERRUN), lock())["update"] is None
    assert eng.state[3]["up"] == 0
    out = eng.process(epoch(0xFFFF_FFFF), lock())
    assert out["update"]["target_epoch"] == 1 and out["update"]["gen"] == 5
    assert eng.state[3]["up"] == 1 and eng.state[3]["uc"] == carr(out)
    eng.write_params(3, {"override": 1}, {0})
    out = eng.process(epoch(0), lock())
    assert out["update"]["carr_rate"] == 0x1111 and out["update"]["code_rate"] == 0x2222
    assert eng.state[3]["uc"] == 0x1111 and eng.state[3]["uk"] == 0x2222
    eng.write_params(3, {"override": 0}, {0})
    # u1: the words of the update from the previous epoch (the override words here).
    out = eng.process(epoch(1), lock())
    assert out["trace"]["u1"] == 0x1111
    eng.write_params(3, {"enable": 0}, {0})
    assert eng.process(epoch(2), lock())["update"] is None
    assert eng.state[3]["up"] == 0
    assert eng.epochs == 5 and eng.updates == 3


def test_record_fields():
    eng = engine()
    lk = lock(loop.LOCK_PESS | loop.LOCK_CN0_VALID, cn0=0x2A00, sym_end=1, sym_valid=1,
              sym_bit=1, sym_soft=0x8123, carr_corr=77)
    out = eng.process(epoch(0, 20000, 3000), lk)
    rec = out["record"]
    assert rec["epoch"]["acc_i"][5] == 55 and rec["band"] == 1
    assert rec["lock"] == dict(lk, fll_corr=0)
    assert rec["pll_disc"] == loop.half_cycle(loop.cordic_angle(20000, 3000)) & 0xFFFF_FFFF
    fresh = loop.LoopEngine("handset")
    out = fresh.process(epoch(0), lk)              # never written: no update, unknown fields
    assert out["update"] is None and out["record"]["pll_disc"] is None


def test_code_filter():
    # First order: FK = T20(e_d, D6) / 2^20 = e_d M 2^-S; second order integrates with D7.
    eng = engine({loop.D6: (1, 0), loop.D7: (1, 4), loop.W: (32800, 11)})
    eng.process(epoch(0), lock())
    out = eng.process(epoch(1, early=(3000, 0), late=(1000, 0)), lock())
    e_d = 16384
    c1 = e_d << 16
    assert out["trace"]["fk"] == ((c1 >> 1) + (e_d << 20)) >> 20
    assert out["update"]["code_rate"] == CODE + out["trace"]["fk"]
    assert eng.state[3]["c"] == c1
    # Clamp at 0 and at CodeRateMax.
    eng = engine({loop.D6: (1, 0)})
    eng.process(epoch(0, code_rate=100), lock())
    out = eng.process(epoch(1, code_rate=100, early=(1000, 0), late=(3000, 0)), lock())
    assert out["trace"]["fk"] == -16384 and out["update"]["code_rate"] == 0
    eng = engine({loop.D6: (1, 0)}, code_aid=0x7FFF_FFFF)
    eng.process(epoch(0, code_rate=params.CODE_RATE_MAX - 5), lock())
    assert eng.state[3]["bk"] == params.CODE_RATE_MAX - 5 - 0x7FFF_FFFF
    out = eng.process(epoch(1, code_rate=params.CODE_RATE_MAX - 5, early=(3000, 0),
                            late=(1000, 0)), lock())
    assert out["update"]["code_rate"] == params.CODE_RATE_MAX


# ---- register window ----------------------------------------------------------------------

@pytest.mark.parametrize("cfg", ["handset", "wearable"])
def test_register_window(cfg):
    eng = loop.LoopEngine(cfg)
    regs = loop.LoopRegs(eng)
    sets = eng.loop_sets
    assert sets == (8 if cfg == "handset" else 4)
    assert regs.access(loop.REG_STG_CTRL, False) == (0x2100, False)
    assert regs.access(0x018, False)[1], "0x018 (the earlier pull-in counts) is unmapped"
    assert regs.access(loop.coef_reg(0, 9) + 4, False) == (0, False)     # SET_MODE[0]
    assert regs.access(loop.coef_reg(0, 9) + 8, False)[1]                 # 0x12C unmapped
    assert regs.access(loop.coef_reg(sets, 0), False)[1]                  # beyond LoopSets
    assert not regs.access(loop.coef_reg(sets - 1, 9), False)[1]
    regs.access(loop.REG_STG_CTRL, True, 0xFFFF_FFFF)
    assert regs.access(loop.REG_STG_CTRL, False)[0] == 0x1777F
    regs.access(loop.mode_reg(1), True, 0xFFFF_FFFF)
    assert regs.access(loop.mode_reg(1), False)[0] == 3
    for off in (loop.REG_LOOP_SWITCHES, loop.REG_LOOP_RB + 60):
        assert regs.access(off, True, 1)[1] and not regs.access(off, False)[1]
    assert regs.access(loop.REG_LOOP_SWITCHES + 4, False)[1]
    # Refusals.
    prm = dict(loop.default_params(), set_pull=sets - 1, set_track=0, set_long=0)
    for off, word in loop.staging_words(prm).items():
        regs.access(off, True, word)
    words = [loop.cmd_word(0, 1), loop.cmd_word(5, 1), loop.cmd_word(loop.CMD_READ, 200),
             loop.cmd_word(loop.CMD_WRITE, 1, ()), loop.cmd_word(loop.CMD_WRITE, 1, (0,), 3)]
    regs.access(loop.REG_STG_SETS, True, loop.pack_sets(dict(prm, set_long=sets)) if sets < 8
                else 0)
    if sets < 8:
        words.append(loop.cmd_word(loop.CMD_WRITE, 1, (1,)))
    for word in words:
        regs.access(loop.REG_LOOP_CMD, True, word)
        assert regs.access(loop.REG_LOOP_CMD_STATUS, False)[0] == loop.STATUS_REFUSED, hex(word)
    if eng.num_fingers < 8:                   # a 3-bit finger field can be beyond NF
        regs.access(loop.REG_STG_CTRL, True, loop.pack_ctrl(dict(prm, fl=eng.num_fingers)))
        regs.access(loop.REG_LOOP_CMD, True, loop.cmd_word(loop.CMD_WRITE, 1, (0,)))
        assert regs.access(loop.REG_LOOP_CMD_STATUS, False)[0] == loop.STATUS_REFUSED
        assert loop.GROUP_CTRL not in eng.written[1]
    # Accepted WRITE, epochs, READ: LOOP_RB against the state.
    regs.access(loop.REG_STG_CTRL, True, loop.pack_ctrl(dict(prm, enable=1, lock_sel=1)))
    regs.access(loop.REG_STG_SETS, True, 0)
    regs.access(loop.REG_STG_RATIO, True, (-loop.RATIO_L1) & 0xFFFFF)
    regs.access(loop.REG_LOOP_CMD, True, loop.cmd_word(loop.CMD_WRITE, 1, (0, 1, 2, 3)))
    assert regs.access(loop.REG_LOOP_CMD_STATUS, False)[0] == loop.STATUS_DONE
    assert params.to_signed(eng.params[1]["ratio"], 20) == -loop.RATIO_L1
    eng.set_coef(0, loop.W, 32800, 11)
    eng.set_coef(0, loop.K1, 1, 1)
    eng.set_coef(0, loop.K3, 3, 8)
    for e in range(3):
        eng.process(epoch(e, 20000, -9000 + 1000 * e, chan=1), lock())
    regs.access(loop.REG_LOOP_CMD, True, loop.cmd_word(loop.CMD_READ, 1))
    rb = [regs.access(loop.REG_LOOP_RB + 4 * k, False)[0] for k in range(loop.LOOP_RB_WORDS)]
    got = loop.state_from_readback(rb)
    for key in loop.STATE_RB_FIELDS:
        want = eng.state[1][key]
        if key in ("bc",):
            want &= 0xFFFF_FFFF
        assert got[key] == want, key
    assert got["pending"] == 0
    assert regs.access(loop.REG_STG_CTRL, False)[0] & (1 << 16)
    assert regs.access(loop.REG_LOOP_EPOCHS, False)[0] == 3
    assert regs.access(loop.REG_LOOP_UPDATES, False)[0] == 3
    regs.access(loop.REG_LOOP_CMD, True, loop.cmd_word(loop.CMD_RESET, 1))
    assert eng.state[1]["valid"] == 0
