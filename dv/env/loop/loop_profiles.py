"""Loop-engine coefficient sets for the tests, designed with the host formulas of the unit page
("Coefficient sets and design") through the reference model's design functions.

recommended_sets() gives the page's recommended profiles for 1 ms epochs on a data channel:
pull-in (first-order wide FLL Bf = 3 Hz, fll_wide, with a second-order PLL Bp = 10 Hz),
tracking (third-order PLL Bp = 15 Hz, no FLL) and long (coh_sym, L = 20, third-order PLL
Bp = 10 Hz at Tm = 20 ms); the DLL bandwidths are the test's choice (the page recommends none):
2 Hz during the pull-in, 1 Hz otherwise, first order.
"""

from __future__ import annotations

FS_HZ = 4.092e6
EPOCH_S = 1e-3
NS = 4092


def one_set(loop, *, bp, third, bf=0.0, length=1, bc=1.0, spacing=1.0, t=EPOCH_S, ns=NS,
            fs=FS_HZ, mode=0, bc_second=False):
    """(ten (M, S) pairs, mode bits) of one set."""
    values = loop.profile_values(bp=bp, t=t, ns=ns, fs_hz=fs, bc=bc, spacing=spacing,
                                 third=third, bf=bf, length=length, bc_second=bc_second)
    return loop.coef_set(values), mode


def recommended_sets(loop, sets=(0, 1, 2), *, spacing=1.0, bc_pull=2.0, bc=1.0, t=EPOCH_S,
                     ns=NS, fs=FS_HZ, symbol=20, pull_third=False, pull_bp=10.0):
    """{set: (pairs, mode)} of the pull-in, tracking and long profiles."""
    pull, track, long_ = sets
    return {
        pull: one_set(loop, bp=pull_bp, third=pull_third, bf=3.0, bc=bc_pull, spacing=spacing,
                      t=t, ns=ns, fs=fs, mode=loop.MODE_FLL_WIDE),
        track: one_set(loop, bp=15.0, third=True, bc=bc, spacing=spacing, t=t, ns=ns, fs=fs),
        long_: one_set(loop, bp=10.0, third=True, length=symbol, bc=bc, spacing=spacing, t=t,
                       ns=ns, fs=fs, mode=loop.MODE_COH_SYM),
    }


def channel_params(loop, *, pilot=0, sets=(0, 1, 2), fingers=(0, 1, 2), ratio=None,
                   carr_aid=0, code_aid=0, carr_ovr=0, code_ovr=0, lock_sel=0, band=0,
                   enable=1, override=0):
    """Every parameter field of a closed-loop channel on the given sets."""
    fe, fp, fl = fingers
    r = loop.RATIO_L1 if ratio is None else ratio
    return dict(enable=enable, override=override, pilot=pilot, band=band, fe=fe, fp=fp, fl=fl,
                lock_sel=lock_sel, set_pull=sets[0], set_track=sets[1], set_long=sets[2],
                ratio=r & 0xFFFFF, carr_aid=carr_aid & 0xFFFF_FFFF,
                code_aid=code_aid & 0xFFFF_FFFF, carr_ovr=carr_ovr & 0xFFFF_FFFF,
                code_ovr=code_ovr & 0xFFFF_FFFF)


def program_model(loop, engine, chan, set_defs: dict, prm: dict) -> None:
    """Coefficient sets {set: (pairs, mode)} and one channel's parameters into a LoopEngine."""
    for s, (pairs, mode) in set_defs.items():
        for k, (mant, shift) in enumerate(pairs):
            engine.set_coef(s, k, mant, shift)
        engine.set_mode(s, mode)
    engine.write_params(chan, prm, {0, 1, 2, 3})
