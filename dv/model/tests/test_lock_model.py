"""The lock unit's model (acg_model.lock) against values worked out by hand from the unit page:
the logarithm tables as the page lists them, the phase-lock counting convention (on which epoch
each indicator changes), restarts, the prompt, C/N0 blocks and smoothing, code lock, the energy
search on a small symbol length, code symbol timing and symbols, the false-lock detector and
its correction, the lock-change interrupt, and the register window."""

import math

import pytest

from acg_model import lock

# The tables as the unit page types them.
PAGE_EXP = (0, 771, 1541, 2312, 3083, 3853, 4624, 5394, 6165, 6936, 7706, 8477, 9248, 10018,
            10789, 11560, 12330, 13101, 13871, 14642, 15413, 16183, 16954, 17725, 18495, 19266,
            20037, 20807, 21578, 22348, 23119, 23890, 24660, 25431, 26202, 26972, 27743, 28514,
            29284, 30055, 30825)
PAGE_MANT = (9, 26, 43, 59, 76, 92, 108, 123, 139, 154, 169, 184, 198, 213, 227, 241, 255, 269,
             282, 296, 309, 322, 335, 348, 360, 373, 385, 397, 410, 421, 433, 445, 457, 468, 479,
             491, 502, 513, 524, 534, 545, 556, 566, 577, 587, 597, 607, 617, 627, 637, 647, 656,
             666, 675, 685, 694, 704, 713, 722, 731, 740, 749, 758, 766)


def ep(chan=0, idx=0, ip=0, qp=0, gen=0, fp=1, nf=4):
    acc_i = [0] * nf
    acc_q = [0] * nf
    acc_i[fp], acc_q[fp] = ip, qp
    return {"chan": chan, "gen": gen, "epoch_idx": idx, "acc_i": acc_i, "acc_q": acc_q}


def unit(**prm):
    u = lock.LockUnit("wearable")
    p = dict(enable=1, mode=0, fp=1, ps=0, win=20, sym_len=20, sym_ofs=0, cn0_ofs=7680)
    p.update(prm)
    assert not lock.param_errors(lock.default_params() | p, 4)
    u.write_params(0, p)
    return u


def run(u, prompts, chan=0, first_idx=0, gen=0):
    return [u.process(ep(chan, first_idx + n, i, q, gen)) for n, (i, q) in enumerate(prompts)]


def bits(infos, mask):
    return [bool(x["status"] & mask) for x in infos]


# ---- logarithm ---------------------------------------------------------------------------------
def test_tables_as_typed():
    assert lock.EXP == PAGE_EXP
    assert lock.MANT == PAGE_MANT


def test_db_accuracy():
    for x in list(range(1, 5000)) + [2 ** p + d for p in range(12, 41) for d in (-1, 0, 1, 7777)
                                     if 1 <= 2 ** p + d < 2 ** 41]:
        assert abs(lock.db(x) - 2560 * math.log10(x)) <= 9.6, x
    assert lock.db(1) == 9 and lock.db(64) == PAGE_EXP[6] + 9 and lock.db(127) == 4624 + 766


# ---- phase lock --------------------------------------------------------------------------------
def test_phase_lock_counting_convention():
    u = unit()
    # Good prompts of |Ip| = 400 hold F below 16 x 266 = 4256; one prompt of |Qp| = 32767
    # moves F by floor(1619 x (-524272 - F) / 65536) < -12900, below 0 at once, and the bad
    # prompts keep it there.
    good = [(400, 0)] * 300
    bad = [(0, 32767)] * 300
    out = run(u, good + bad)
    opt, pess = bits(out, lock.ST_OPT), bits(out, lock.ST_PESS)
    # Optimistic on the first good epoch; pessimistic on the 50th consecutive good epoch.
    assert opt[0] and not pess[48] and pess[49] and all(pess[49:300])
    # Pessimistic lost on the first bad epoch; optimistic still set on the 239th consecutive
    # bad epoch and lost on the 240th.
    assert not pess[300]
    assert opt[300 + 238] and not opt[300 + 239]


def test_phase_lock_filter_values():
    u = unit()
    out = run(u, [(1000, 0), (1000, 0), (0, 300)])
    st = u.state[0]
    # Dp = floor(43647 * 1000 / 65536) - 0 = 666; F1 = floor(1619 * 10656 / 65536) = 263;
    # F2 = 263 + floor(1619 * (10656 - 263) / 65536) = 519; Dp = -300:
    # F3 = 519 + floor(1619 * (-4800 - 519) / 65536) = 519 - 132 = 387 (> 0: still good).
    assert st.F == 387 and st.pc == 3 and st.oc == 0
    assert all(x["status"] & lock.ST_OPT for x in out)


def test_phase_lock_zero_counts():
    u = unit()
    u.globals[lock.REG_LOCK_CNT] = 0
    out = run(u, [(4000, 0), (4000, 0), (0, 30000), (4000, 0)])
    assert bits(out, lock.ST_PESS) == [True, True, False, False]
    # good returns only when F is above 0 again
    assert bits(out, lock.ST_OPT) == [True, True, False, False]


# ---- enable and restart -----------------------------------------------------------------------
def test_disabled_and_unwritten_give_zero_and_restart():
    u = lock.LockUnit("wearable")
    assert u.process(ep(3, 5, 4000, 0)) == lock.zero_info()
    u = unit()
    run(u, [(4000, 0)] * 60)
    assert u.state[0].pess
    u.write_params(0, dict(u.params[0], enable=0))
    assert u.process(ep(0, 60, 4000, 0)) == lock.zero_info()
    assert u.restart[0]
    u.write_params(0, dict(u.params[0], enable=1))
    out = u.process(ep(0, 61, 4000, 0))
    assert out["status"] == lock.ST_OPT and u.state[0].k == 1


@pytest.mark.parametrize("how", ["epoch_idx", "gen", "write", "reset"])
def test_restart_conditions(how):
    u = unit()
    run(u, [(4000, 0)] * 60)
    assert u.state[0].pess and u.state[0].k == 60
    idx, gen = 60, 0
    if how == "epoch_idx":
        idx = 0
    elif how == "gen":
        gen = 1
    elif how == "write":
        u.write_params(0, u.params[0])
    else:
        u.reset_state(0)
    out = u.process(ep(0, idx, 4000, 0, gen))
    assert out["status"] == lock.ST_OPT and u.state[0].k == 1 and u.state[0].gen == gen
    # Without a restart condition the state carries on.
    out = u.process(ep(0, idx + 1, 4000, 0, gen))
    assert u.state[0].k == 2


def test_prompt_shift_and_saturation():
    assert lock.prompt_of(-1, 0) == -1 and lock.prompt_of(-1, 3) == -1
    assert lock.prompt_of(-9, 3) == -2 and lock.prompt_of(9, 3) == 1
    assert lock.prompt_of((1 << 31) - 1, 0) == 32767 and lock.prompt_of(-(1 << 31), 0) == -32768
    assert lock.prompt_of(-(1 << 31), 16) == -32768 and lock.prompt_of(-(1 << 31), 17) == -16384
    assert lock.prompt_shift_for(4000) == 3 and lock.prompt_shift_for(300) == 0


# ---- C/N0 --------------------------------------------------------------------------------------
def test_cn0_block_by_hand():
    u = unit(win=2)
    out = run(u, [(3, 0), (1, 0), (2, 1), (0, 1)])
    # block 1: W = 10, NBP = 16, D = 6, E = 4; dB(6) = 1541 + 457, dB(4) = 1541 + 9.
    assert out[0]["cn0"] == 0 and out[1]["cn0"] == 7680 + 457 - 9
    # block 2: W = 6, NBP = 8, D = 2, E = 4; Ds = 6 + floor(-4 / 8) = 5, Es = 4 + 0 = 4:
    # dB(5) = 1541 + MANT[16] = 1541 + 255.
    assert out[3]["cn0"] == 7680 + 255 - 9
    assert u.state[0].Ds == 5 and u.state[0].Es == 4 and u.state[0].nb == 2
    assert not out[3]["status"] & lock.ST_CN0_VALID


def test_cn0_limits_valid_and_code_lock():
    u = unit(win=2)
    out = run(u, [(100, 0)] * 8)
    # constant prompts: E = 0, D > 0 -> 65535
    assert out[1]["cn0"] == 65535
    valid = bits(out, lock.ST_CN0_VALID)
    assert valid == [False] * 7 + [True]          # CN0_MIN = 4 blocks of 2
    assert bits(out, lock.ST_CODE) == valid
    u = unit(win=2)
    out = run(u, [(1, 0), (-1, 0)] * 4)            # D = -2 <= 0 -> 0
    assert all(x["cn0"] == 0 for x in out) and not out[-1]["status"] & lock.ST_CODE
    assert out[-1]["status"] & lock.ST_CN0_VALID
    u = unit(win=2)
    u.globals[lock.REG_CN0_CFG] = 0x0003           # CN0_MIN = 0 acts as 1
    out = run(u, [(3, 0), (1, 0)])
    assert bits(out, lock.ST_CN0_VALID) == [False, True]
    u.globals[lock.REG_CL_THR] = 8127
    assert u.process(ep(0, 2, 3, 0))["status"] & lock.ST_CODE
    u.globals[lock.REG_CL_THR] = 8129
    assert not u.process(ep(0, 3, 1, 0))["status"] & lock.ST_CODE


def test_cn0_block_cut_by_symbol_end():
    # mode 2, L = 3, M = 2, sym_ofs = 0: symbols end at epochs 2, 5, 8; blocks end when
    # bc reaches 2 and restart at a symbol end: blocks (0,1) and (3,4), (6,7); the epoch 2
    # and 5 are cut.
    u = unit(mode=2, win=2, sym_len=3)
    ends = []
    for n in range(9):
        before = u.state[0].nb
        u.process(ep(0, n, 5 + n, 0))
        if u.state[0].nb != before:
            ends.append(n)
    assert ends == [1, 4, 7]


# ---- symbol timing and symbols ------------------------------------------------------------------
def test_code_symbol_timing():
    u = unit(mode=2, win=4, sym_len=4, sym_ofs=1)
    ips = [10, -20, 30, 1, 2, 3, -40, 5, 5, 5, 5]
    out = run(u, [(i, 0) for i in ips])
    assert [x["sym_end"] for x in out] == [0, 0, 1, 0, 0, 0, 1, 0, 0, 0, 1]
    assert [x["sym_valid"] for x in out] == [0, 0, 0, 0, 0, 0, 1, 0, 0, 0, 1]
    # SS = 1 + 2 + 3 - 40 = -34, s = bitlen(3) = 2: floor(-34 / 4) = -9.
    assert out[6]["sym_bit"] == 1 and out[6]["sym_soft"] == -9
    assert out[10]["sym_bit"] == 0 and out[10]["sym_soft"] == 5
    assert all(x["status"] & lock.ST_SYNC for x in out)
    # A restart that is not at epoch 0 leaves mode 2 without timing.
    u.reset_state(0)
    out = run(u, [(1, 0)] * 5, first_idx=11)
    assert not any(x["sym_end"] or x["status"] & lock.ST_SYNC for x in out)


def test_code_symbols_length_one():
    u = unit(mode=2, win=2, sym_len=1)
    out = run(u, [(-3, 0), (4, 0)])
    assert [(x["sym_end"], x["sym_valid"], x["sym_bit"], x["sym_soft"]) for x in out] == \
        [(1, 1, 1, -3), (1, 1, 0, 4)]


def test_energy_search_small():
    # L = M = 4, NCONF = 2, BS = 1, CM = 1 (best at least twice the margin of the second):
    # epochs 0..2 end a negative bit, then bits of 4 epochs alternating from epoch 3, so that
    # every bit boundary is a transition.
    u = unit(mode=1, win=4, sym_len=4)
    u.globals[lock.REG_BSYNC_CFG] = (2 << 8) | (1 << 4) | 1
    signs = [-1] * 3 + ([1] * 4 + [-1] * 4) * 3
    out = run(u, [(256 * s, 0) for s in signs])
    st = u.state[0]
    # First round k = 4..7, windows k-3..k: k = 4 (- - + +) e = 0; k = 5 (- + + +)
    # e = 512^2 / 256 = 1024; k = 6 (epochs 3..6, one bit) e = 1024^2 / 256 = 4096; k = 7
    # (+ + + -) 1024. Bin 2 is best, 4096 - 1024 >= 4096 / 2: vote, cand = 2, stab = 1.
    assert st.edge == 2 and st.sync
    # first round decision at k = 7: vote, cand = 2, stab = 1; second at k = 11: stab = 2 ->
    # sync from k = 11 on, taking effect at k = 12.
    first_sync = next(n for n, x in enumerate(out) if x["status"] & lock.ST_SYNC)
    assert first_sync == 11
    ends = [n for n, x in enumerate(out) if x["sym_end"]]
    assert ends and ends[0] == 14 and all(e % 4 == 2 for e in ends)
    # the first symbol after sync (epochs 12..14) is short: not valid; then full ones.
    assert out[14]["sym_valid"] == 0 and out[18]["sym_valid"] == 1


def test_energy_search_ties_and_round_max():
    st = lock.ChanState()
    u = unit(mode=1, win=4, sym_len=4)
    u.globals[lock.REG_BSYNC_CFG] = (1 << 8) | (0 << 4) | 0
    for k, nbp in zip(range(4, 8), [5 << 8, 9 << 8, 9 << 8, 3 << 8]):
        u._bit_search(st, k, 4, nbp)
    # equal maxima: the lowest bin, second = best, vote fails (best - second = 0 >= 9 >> 0 no)
    assert (st.best, st.second, st.bidx, st.stab, st.sync) == (9, 9, 1, 0, False)


# ---- false lock --------------------------------------------------------------------------------
def fl_unit(cl_thr=0, mode=2, **prm):
    """A mode-2 channel with NFL = 1, FS = 4 and code lock from the first block end on
    (CN0_MIN = 1, CL_THR = cl_thr)."""
    u = unit(mode=mode, fl_en=1, **prm)
    u.globals[lock.REG_FLOCK_CFG] = (4 << 8) | 1      # NFL = 1, FS = 4
    u.globals[lock.REG_CN0_CFG] = 0x0003              # CN0_MIN = 0 acts as 1
    u.globals[lock.REG_CL_THR] = cl_thr
    return u


def test_false_lock_detection_and_correction():
    u = fl_unit(win=2, sym_len=2, fl_auto=1, corr=-1234)
    out = run(u, [(100, -10), (100, 10)] * 2 + [(100, -1), (100, 0)])
    # symbol 1 (epochs 0, 1): dr = sgn(200) (10 - (-10)) = 20 >= floor(200 / 16) = 12, but
    # code_lock_b = 0 (a restart at epoch 0, the first block ends at epoch 1): no decision.
    assert not out[1]["status"] & lock.ST_FALSE and out[1]["fll_corr"] == 0
    assert out[1]["status"] & lock.ST_CODE
    # symbol 2 (epochs 2, 3): the same drift in code lock.
    assert out[3]["status"] & lock.ST_FALSE and out[3]["fll_corr"] == 1
    assert out[3]["carr_corr"] == -1234               # fa > 0: corr itself
    # symbol 3 (epochs 4, 5): the period restarts after the decision: fa = 0 - (-1) = 1 < 12.
    assert not out[5]["status"] & lock.ST_FALSE and out[5]["fll_corr"] == 0
    assert out[5]["carr_corr"] == 0


def test_false_lock_full_symbol_drift():
    # L = 3: Qp runs -10, 0, 10 with Ip +100, +100, -50; SS = 150, dr = +(10 - (-10)) = 20 >=
    # floor(150 / 16) = 9. (The per-epoch Costas error sgn(Ip) Qp of an earlier page revision,
    # -10, 0, -10, gives no drift here.)
    u = fl_unit(win=3, sym_len=3, fl_auto=1, corr=77)
    out = run(u, [(100, -10), (100, 0), (-50, 10)] * 2)
    assert not out[2]["fll_corr"]                     # not yet in code lock
    assert out[5]["status"] & lock.ST_FALSE and out[5]["carr_corr"] == 77
    # The drift is the change over the symbol only: the first epoch's Qp is taken afresh at
    # each symbol start (a jump between symbols adds nothing).
    u = fl_unit(win=2, sym_len=2, fl_auto=1, corr=77)
    out = run(u, [(100, 5), (100, 5), (100, -300), (100, -300), (100, 300), (100, 300)])
    assert not any(x["status"] & lock.ST_FALSE or x["fll_corr"] for x in out)


def test_false_lock_needs_code_lock():
    u = fl_unit(cl_thr=0xFFFF, win=2, sym_len=2, fl_auto=1, corr=5)
    out = run(u, [(100, -10), (100, 10)] * 4)
    assert not any(x["status"] & (lock.ST_FALSE | lock.ST_CODE) or x["fll_corr"] for x in out)
    # A restart clears code_lock_b: the first symbol after it is not decided.
    u = fl_unit(win=2, sym_len=2, fl_auto=1, corr=5)
    run(u, [(100, -10), (100, 10)] * 2)
    u.reset_state(0)
    out = run(u, [(100, -10), (100, 10)] * 2)         # restarted at epoch 0 (mode 2 syncs)
    assert [bool(x["fll_corr"]) for x in out] == [False, False, False, True]


def test_false_lock_sign_and_inactive():
    u = fl_unit(win=2, sym_len=2, fl_auto=1, corr=-(1 << 31))
    out = run(u, [(-100, -10), (-100, 10)] * 2)       # sgn(SS) = -1: dr = -20
    assert out[3]["fll_corr"] == 1 and out[3]["carr_corr"] == -(1 << 31)
    u = fl_unit(win=2, sym_len=2, fl_auto=1, corr=5)
    out = run(u, [(-100, -10), (-100, 10)] * 2)
    assert out[3]["fll_corr"] == 1 and out[3]["carr_corr"] == -5
    u = fl_unit(win=2, sym_len=2, fl_auto=0, corr=5)
    out = run(u, [(100, -10), (100, 10)] * 2)
    assert out[3]["status"] & lock.ST_FALSE and out[3]["fll_corr"] == 0
    u = fl_unit(win=2, sym_len=2, fl_auto=1, corr=5, mode=0)
    out = run(u, [(100, -10), (100, 10)] * 3)
    assert not any(x["status"] & lock.ST_FALSE or x["fll_corr"] for x in out)


# ---- interrupt ----------------------------------------------------------------------------------
def test_lock_change_interrupt_coalescing():
    u = unit()
    regs = lock.LockRegs(u)
    assert regs.access(lock.REG_LOCK_IEN, True, 1) == (1, False)
    run(u, [(400, 0)])                                # opt set: change, event
    assert u.events == 1 and u.chg[0]
    run(u, [(400, 0)] * 60, first_idx=1)              # pess set: change, pending: no event
    assert u.events == 1
    assert regs.access(lock.REG_LOCK_CHG, False) == (1, False)
    regs.access(lock.REG_LOCK_CHG, True, 1)
    assert not u.chg[0]
    run(u, [(400, 0)] * 5, first_idx=61)              # no change: nothing
    assert u.events == 1 and not u.chg[0]
    u.globals[lock.REG_LOCK_IRQ_MASK] = lock.ST_CN0_VALID
    run(u, [(0, 32767)], first_idx=66)                # pess lost, outside the mask
    assert not u.chg[0]
    assert regs.access(lock.REG_LOCK_STAT, False)[0] & 0xFF == u.stat[0] == lock.ST_OPT
    # IEN clear: the bit is set without an event; setting IEN afterwards gives none.
    u.globals[lock.REG_LOCK_IRQ_MASK] = 0x37
    regs.access(lock.REG_LOCK_IEN, True, 0)
    u.write_params(0, dict(u.params[0], enable=0))
    run(u, [(1, 0)], first_idx=67)
    assert u.chg[0] and u.events == 1 and u.stat[0] == 0
    regs.access(lock.REG_LOCK_IEN, True, 1)
    assert u.events == 1


# ---- registers ----------------------------------------------------------------------------------
def test_register_resets_and_rules():
    u = lock.LockUnit("wearable")
    r = lock.LockRegs(u)
    want = {0x004: 0, 0x010: 0x100, 0x014: 0x1414, 0x018: 0x1E00, 0x01C: 0, 0x040: 0, 0x04C: 0,
            0x080: 0x653, 0x084: 0xAA7F, 0x088: 0x00F00032, 0x08C: 0x403, 0x090: 0x1900,
            0x094: 0x3256, 0x098: 0x432, 0x09C: 0x37, 0x0A0: 0, 0x100: 0, 0x104: 0, 0x200: 0,
            0x280: 0, 0x000: 0}
    for off, val in want.items():
        assert r.access(off, False) == (val, False), hex(off)
    for off in (0x008, 0x020, 0x050, 0x0A4, 0x108, 0x204, 0x284, 0xFFC, 0x002):
        assert r.access(off, False)[1], hex(off)
    for off in (0x004, 0x040, 0x0A0, 0x100):
        assert r.access(off, True, 1)[1], hex(off)
    assert r.access(0x080, True, 0xFFFF_FFFF, 0x3)[1]
    assert r.access(0x080, False)[0] == 0x653
    assert r.access(0x080, True, 0xFFFF_FFFF) == (0xFFFF, False)
    assert r.access(0x08C, True, 0xFFFF_FFFF) == (0xFF07, False)
    assert r.access(0x010, True, 0xFFFF_FFFF) == (0x1F0737, False)
    assert r.access(0x280, True, 0xFFFF_FFFF) == (0xFF, False)


def test_register_commands():
    u = lock.LockUnit("wearable")
    r = lock.LockRegs(u)
    for stg in ({0x010: 0x401}, {0x010: 0x31}, {0x014: 0x1401}, {0x014: 0x1415},
                {0x014: 0x1514}, {0x014: 0x1414 | (20 << 16)}, {0x014: 0x0000}):
        r.reset()
        for off, val in stg.items():
            r.access(off, True, val)
        r.access(0x000, True, 0x100)
        assert r.status == lock.STATUS_REFUSED and not u.written[0], stg
    r.reset()
    for word in (0x008, 0x408, 0x000, 0xF00):
        r.access(0x000, True, word)
        assert r.status == lock.STATUS_REFUSED
    r.access(0x010, True, 0x0003_0111)                # enable, mode 1, fp 1, ps 3
    r.access(0x000, True, 0x105)
    assert r.status == lock.STATUS_DONE and u.written[5] and u.params[5]["ps"] == 3
    r.access(0x000, True, 0x205)
    assert r.status == lock.STATUS_DONE and r.rb == [0] * 4
    for n in range(25):
        u.process(ep(5, n, 4000, 0, fp=1))
    r.access(0x000, True, 0x205)
    st = u.state[5]
    assert r.rb[0] == st.status() | st.cn0 << 16 and r.rb[1] == st.F
    assert r.rb[2] == st.pc and r.rb[3] == 25 % 20
    assert r.access(0x010, False)[0] == 0x0003_0111
    r.access(0x000, True, 0x305)
    assert u.restart[5]
