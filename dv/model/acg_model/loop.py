"""Tracking-loop engine: parameter switches, lock-driven profiles, discriminators, the predictive
carrier filter, the code filter and the NCO write-back per processed epoch, bit-exact with
integer arithmetic only (the numeric specification of the loop unit page).

Per processed epoch e of a channel, in the page's order:
  switch      a pending parameter set replaces the active groups when its condition holds (at
              the next host commit: shadow_host or epoch_idx 0; at epoch E: (idx - E) mod 2^32
              < 2^31)
  profile     set_pull on false_lock or without the selected phase lock, set_long after bit
              sync, else set_track; the set's modes fll_wide and coh_sym
  init        state invalid, epoch_idx 0, shadow_host, late_update, enable 0, override 1 or the
              lock unit's fll_corr: re-base BC = carr_rate - HC (+ carr_corr), BK = code_rate -
              HK - KA, filters zero
  period      long = coh_sym and not init: early, prompt and late summed over the lock unit's
              symbol, measured at sym_end (hold epochs in between); otherwise the epoch itself
  discrim.    th = ANG(N16(prompt)) (ANG(0, 0) = 0); e_p = th (pilot) or h(th); d = th - thr;
              e_f = d (pilot, fll_wide) or h(d); e_d = (env E - env L) / (env E + env L) x 2^15
  carrier     predictor p, w, a, yp over the residual after aiding: time update with the
              replica's advance y = D N, PLL and FLL innovations (consecutive-quarter rule of the
              wide FLL), controller over the two-boundary delay, FC = sat_24(v / 2^16) W
  code        C' = C + T20(e_d, D7), FK = ((C + C') / 2 + T20(e_d, D6)) / 2^20
  words       carr_new = wrap_32(BC + HC + FC), code_new = clamp(BK + HK + FK + KA), KA =
              floor((HC + FC) R / 2^24) with a signed R
  update      for epoch_idx + 2 when enable and not overrun: override words, the last words in
              a hold epoch, else the new words
  record      the epoch unchanged, band, e_p, e_f, e_d (0 in a hold epoch), the lock results
              with fll_corr applied only with enable and without override

The register window (LOOP_CMD with its staging registers and timings, LOOP_RB readback, the
counters, the coefficient and mode registers) is modelled at transaction level by LoopRegs: a
command completes at once, so a test waits for LOOP_CMD_STATUS.busy to clear before its next
access. Values held in the engine are two's-complement integers; updates and record fields are
returned as the unsigned bit patterns of their struct fields.

Host-side coefficient design (the page's "Coefficient sets and design", floating point, not part
of the bit-exact path): design_pll, design_fll, design_dll, coef_w, coef_q, coef_set.
"""

from __future__ import annotations

import math

import numpy as np

from . import params

MASK32 = (1 << 32) - 1

# ---- Constants of the loop unit page (acg_loop_pkg) --------------------------------------------
SETS_PER_BAND = 4
NUM_COEFS = 10
COEF_MANT_WIDTH = 16
COEF_SHIFT_WIDTH = 6
CORDIC_ITERS = 15
CORDIC_GUARD_BITS = 2
CORDIC_Z_WIDTH = 18
ERR_WIDTH = 16
NORM_WIDTH = 16
P_WIDTH = 32
W_WIDTH = 48
A_WIDTH = 48
YP_WIDTH = 48
S_WIDTH = 48
C_WIDTH = 52
RATE_WIDTH = 32
ACC_WIDTH = 32
SAMPLES_MAX = (1 << 22) - 1
RATIO_WIDTH = 20
RATIO_FRAC_BITS = 24
DIV_WIDTH = 16
DIV_FRAC_BITS = 15
E_D_MAX = (1 << DIV_FRAC_BITS) - 1
CODE_RATE_MAX = params.CODE_RATE_MAX
EPOCH_CYCLES = 8

# ATAN[i] = round(2^18 atan(2^-i) / (2 pi)), typed from the unit page.
ATAN_TABLE = (32768, 19344, 10221, 5188, 2604, 1303, 652, 326, 163, 81, 41, 20, 10, 5, 3)

# Carrier-to-code aiding ratios of the unit page (units of 2^-24; negative for a spectrally
# inverted front end).
RATIO_L1 = 10894      # 1/1540: GPS L1 C/A, Galileo E1
RATIO_L5 = 145888     # 1/115: GPS L5, Galileo E5a

# Coefficients of a set (index k of COEF[s][k]).
K1, K2, K3, F2, F3, G, W, Q, D6, D7 = range(NUM_COEFS)
COEF_NAMES = ("K1", "K2", "K3", "F2", "F3", "G", "W", "Q", "D6", "D7")
MODE_FLL_WIDE = 1 << 0
MODE_COH_SYM = 1 << 1

# Write groups of a WRITE command (LOOP_CMD[19:16]) and the parameter fields of each.
GROUP_CTRL = 0
GROUP_PROF = 1
GROUP_AID = 2
GROUP_OVR = 3
GROUP_FIELDS = {
    GROUP_CTRL: ("enable", "override", "pilot", "band", "fe", "fp", "fl", "lock_sel"),
    GROUP_PROF: ("set_pull", "set_track", "set_long", "ratio"),
    GROUP_AID: ("carr_aid", "code_aid"),
    GROUP_OVR: ("carr_ovr", "code_ovr"),
}
PARAM_FIELDS = tuple(f for g in sorted(GROUP_FIELDS) for f in GROUP_FIELDS[g])

# WRITE timings (LOOP_CMD[21:20]).
TIMING_NOW = 0
TIMING_COMMIT = 1
TIMING_EPOCH = 2


# ---- Integer helpers ---------------------------------------------------------------------------

def sat(value: int, width: int) -> int:
    """sat_n: clamp to -2^(n-1) .. 2^(n-1) - 1."""
    lo = -(1 << (width - 1))
    hi = (1 << (width - 1)) - 1
    return min(max(int(value), lo), hi)


def wrap(value: int, width: int) -> int:
    """wrap_n: value modulo 2^n into -2^(n-1) .. 2^(n-1) - 1."""
    half = 1 << (width - 1)
    return ((int(value) + half) & ((1 << width) - 1)) - half


def half_cycle(value: int) -> int:
    """h(x) = wrap_15(x): a 2^-16-cycle angle reduced modulo half a cycle."""
    return wrap(value, 15)


def bitlen(m: int) -> int:
    """Number of bits of a non-negative integer (bitlen(0) = 0)."""
    if m < 0:
        raise ValueError("bitlen of a negative value")
    return int(m).bit_length()


def signed32(value: int) -> int:
    return params.to_signed(int(value), 32)


def norm16(a: int, b: int) -> tuple[int, int]:
    """Block normalization N16(a, b) of two signed integers to 16 bits with a common shift."""
    a = int(a)
    b = int(b)
    s = max(0, bitlen(max(abs(a), abs(b))) - (NORM_WIDTH - 1))
    return a >> s, b >> s


def scaled(x: int, mant: int, shift: int, up: int) -> int:
    """floor(x M 2^up / 2^S), exact."""
    prod = int(x) * int(mant)
    e = int(up) - int(shift)
    return prod << e if e >= 0 else prod >> -e


# ---- CORDIC angle ------------------------------------------------------------------------------

def _wrap_z(z: int) -> int:
    return wrap(z, CORDIC_Z_WIDTH)


def cordic_angle(x: int, y: int) -> int:
    """ANG(x, y): four-quadrant angle of (x, y) in 2^-16 cycle (signed 16 bits), 0 for the zero
    vector. x and y are 16-bit signed."""
    x = int(x)
    y = int(y)
    lim = 1 << (NORM_WIDTH - 1)
    if not (-lim <= x < lim and -lim <= y < lim):
        raise ValueError(f"CORDIC input ({x}, {y}) is not 16-bit signed")
    if x == 0 and y == 0:
        return 0
    if x < 0:
        x0, y0, z = -x, -y, 1 << (CORDIC_Z_WIDTH - 1)
    else:
        x0, y0, z = x, y, 0
    z = _wrap_z(z)
    xi = x0 << CORDIC_GUARD_BITS
    yi = y0 << CORDIC_GUARD_BITS
    for i in range(CORDIC_ITERS):
        if yi >= 0:
            xi, yi, z = xi + (yi >> i), yi - (xi >> i), z + ATAN_TABLE[i]
        else:
            xi, yi, z = xi - (yi >> i), yi + (xi >> i), z - ATAN_TABLE[i]
        z = _wrap_z(z)
    return z >> (CORDIC_Z_WIDTH - ERR_WIDTH)


# ---- Discriminators ----------------------------------------------------------------------------

def envelope(i: int, q: int) -> int:
    """env(I, Q) = max(M, M - floor(M/8) + floor(m/2)), M = max(|I|, |Q|), m = min(|I|, |Q|)."""
    big = max(abs(int(i)), abs(int(q)))
    small = min(abs(int(i)), abs(int(q)))
    return max(big, big - (big >> 3) + (small >> 1))


def dll_ratio(env_early: int, env_late: int) -> int:
    """e_d from the two envelopes: (EE - EL) / (EE + EL) x 2^15 through 16-bit operands."""
    num = int(env_early) - int(env_late)
    den = int(env_early) + int(env_late)
    s = max(0, bitlen(den) - DIV_WIDTH)
    d = den >> s
    r = abs(num) >> s
    q = (r << DIV_FRAC_BITS) // d if d > 0 else 0
    q = min(q, E_D_MAX)
    return -q if num < 0 else q


def dll_disc(ie: int, qe: int, il: int, ql: int) -> int:
    """e_d of the early and late values."""
    return dll_ratio(envelope(ie, qe), envelope(il, ql))


def phase_disc(th: int, pilot: int) -> int:
    """e_p of the prompt angle th."""
    return int(th) if pilot else half_cycle(th)


def freq_disc(th: int, thr: int, pilot: int, fll_wide: int) -> tuple[int, int]:
    """(d, e_f) of the prompt angle th and the reference angle thr."""
    d = wrap(int(th) - int(thr), ERR_WIDTH)
    return d, (d if (pilot or fll_wide) else half_cycle(d))


def quarter(x: int) -> int:
    """qx of the wide FLL: +1 beyond +a quarter cycle, -1 beyond -a quarter cycle, else 0."""
    if x >= 1 << 14:
        return 1
    if x < -(1 << 14):
        return -1
    return 0


# ---- Host coefficient design (floating point; the engine computes none of it) ------------------

def coef_encode(value: float) -> tuple[int, int]:
    """(M, S) with M * 2^-S closest to value >= 0, M as large as 16 bits allow (S <= 63)."""
    if value < 0:
        raise ValueError("coefficients are unsigned")
    if value == 0:
        return 0, 0
    shift = 0
    while shift < (1 << COEF_SHIFT_WIDTH) - 1 and value * 2.0 ** (shift + 1) < (1 << 16) - 0.5:
        shift += 1
    mant = int(round(value * 2.0 ** shift))
    if mant >= 1 << COEF_MANT_WIDTH:
        raise ValueError(f"coefficient {value} does not fit 16 bits at shift 0")
    return mant, shift


def coef_value(mant: int, shift: int) -> float:
    return int(mant) * 2.0 ** -int(shift)


def prewarp(bp: float, tm: float, third: bool) -> float:
    """B' = Bp r(Bp Tm) of the PLL design."""
    x = bp * tm
    if third:
        return bp * (0.997 - 1.586 * x + 1.673 * x * x)
    return bp * (0.984 - 1.861 * x + 2.646 * x * x)


def prototype_poles(bn: float, tm: float, third: bool) -> np.ndarray:
    """z_i = exp(s_i Tm) of the thesis's prototype of noise bandwidth bn."""
    if third:
        w0 = bn / 0.7845
        s = np.roots([1.0, 2.4 * w0, 1.1 * w0 * w0, w0 ** 3])
    else:
        w0 = bn / 0.53
        s = np.roots([1.0, 1.414 * w0, w0 * w0])
    return np.exp(s * tm)


def estimator_matrices(length: int, third: bool) -> tuple[np.ndarray, np.ndarray]:
    """(F_L, H_L) of a period of L epochs (states p, w, a; or p, w for second order)."""
    L = float(length)
    f = np.array([[1.0, L, L * (L - 1) / 2.0], [0.0, 1.0, L], [0.0, 0.0, 1.0]])
    h = np.array([1.0, L / 2.0, (L - 1) * (2 * L - 1) / 12.0])
    if not third:
        return f[:2, :2], h[:2]
    return f, h


def error_charpoly(k: np.ndarray, length: int, third: bool) -> np.ndarray:
    """Coefficients (highest first) of det(z I - (F_L - K H_L))."""
    f, h = estimator_matrices(length, third)
    return np.real(np.poly(f - np.outer(k, h)))


def design_pll(bp: float, tm: float, length: int = 1, third: bool = True) -> dict:
    """PLL gains {K1, K2, K3, G} (and Q for length > 1) of noise bandwidth bp, period tm =
    length x epoch, as the page designs them."""
    z = prototype_poles(prewarp(bp, tm, third), tm, third)
    target = np.real(np.poly(z))
    n = 3 if third else 2
    if length == 1:
        if third:
            c2, c1, c0 = target[1], target[2], target[3]
            p1 = 1 + c2 + c1 + c0
            pm1 = -1 + c2 - c1 + c0
            k3 = p1
            k1 = 2 + pm1 / 4.0
            k2 = 2 * (c2 + 3 - k1)
            gains = [k1, k2, k3]
        else:
            c1, c0 = target[1], target[2]
            gains = [(3 + c1 - c0) / 2.0, 1 + c1 + c0]
    else:
        base = error_charpoly(np.zeros(n), length, third)
        cols = [error_charpoly(np.eye(n)[j], length, third) - base for j in range(n)]
        mat = np.array(cols).T[1:]
        gains = list(np.linalg.solve(mat, target[1:] - base[1:]))
    out = {K1: gains[0], K2: gains[1], K3: gains[2] if third else 0.0, G: 1.0 / length}
    if length > 1:
        out[Q] = 1.0 / length
    return out


def design_fll(bf: float, t: float, second: bool = False) -> dict:
    """FLL gains {F2, F3} of noise bandwidth bf at epoch t."""
    if bf <= 0:
        return {F2: 0.0, F3: 0.0}
    if not second:
        return {F2: 1.0 - math.exp(-4.0 * bf * t), F3: 0.0}
    wf = bf / 0.53
    z = np.exp(np.roots([1.0, 1.414 * wf, wf * wf]) * t)
    tr = float(np.real(z[0] + z[1]))
    dt = float(np.real(z[0] * z[1]))
    f3 = 1.0 + dt - tr
    return {F2: 2.0 + f3 / 2.0 - tr, F3: f3}


def coef_w(ns: float) -> float:
    """W = 2^16 / Ns."""
    return 2.0 ** 16 / ns


def dll_slope(spacing: float) -> float:
    """g = (2 - Dc) / 2, chips of code error per unit of the DLL ratio (triangular peak)."""
    return (2.0 - spacing) / 2.0


def design_dll(bc: float, tm: float, spacing: float, fs_hz: float, second: bool = False) -> dict:
    """DLL coefficients {D6, D7} of code-loop noise bandwidth bc and early-late spacing Dc."""
    sk = 2.0 ** 32 / fs_hz
    unit = dll_slope(spacing) * sk / 2.0 ** 15
    if not second:
        return {D6: 4.0 * bc * unit, D7: 0.0}
    wc = bc / 0.53
    return {D6: 1.414 * wc * unit, D7: wc * wc * tm * unit}


def coef_set(values: dict) -> list[tuple[int, int]]:
    """Ten (M, S) pairs of a set from values keyed by coefficient index (missing: 0)."""
    return [coef_encode(values.get(k, 0.0)) for k in range(NUM_COEFS)]


def profile_values(*, bp: float, t: float, ns: float, fs_hz: float, bc: float, spacing: float,
                   third: bool = True, bf: float = 0.0, fll_second: bool = False,
                   length: int = 1, bc_second: bool = False) -> dict:
    """Every coefficient value of one set: PLL (bp, order, period length x t), FLL assist bf,
    the word conversion of ns samples per epoch, the DLL."""
    values = design_pll(bp, t * length, length, third)
    if length == 1:
        values.update(design_fll(bf, t, fll_second))
    values[W] = coef_w(ns)
    values.update(design_dll(bc, t * length, spacing, fs_hz, bc_second))
    return values


# ---- The engine --------------------------------------------------------------------------------

class LoopUnknown(ValueError):
    """An epoch whose result depends on parameters that were never written."""


def default_params() -> dict:
    """A parameter dict with every field 0 and the reset finger map (0, 1, 2)."""
    prm = {f: 0 for f in PARAM_FIELDS}
    prm.update(fe=0, fp=1, fl=2)
    return prm


def zero_lock() -> dict:
    """lock_info_t with every field 0 (status as the packed lock byte)."""
    return {"status": 0, "cn0": 0, "sym_end": 0, "sym_valid": 0, "sym_bit": 0, "sym_soft": 0,
            "fll_corr": 0, "carr_corr": 0}


# lock_status_t bits of the lock byte.
LOCK_OPT = 1 << 0
LOCK_PESS = 1 << 1
LOCK_CODE = 1 << 2
LOCK_CN0_VALID = 1 << 3
LOCK_BIT_SYNC = 1 << 4
LOCK_FALSE = 1 << 5


def _resolve_cfg(cfg) -> dict:
    if cfg is None:
        return dict(params.CFG_HANDSET)
    if isinstance(cfg, str):
        return dict(params.CONFIGS[cfg])
    return dict(cfg)


STATE_FIELDS = ("bc", "bk", "p", "w", "a", "yp", "c", "thr", "rv", "q", "uc", "uk", "up", "s",
                "full", "prev_sym_end")


def new_state() -> dict:
    """The per-channel state after reset: invalid (a flop), the fields of the state RAM unknown
    (None) until an epoch writes them."""
    st = {f: None for f in STATE_FIELDS}
    st.update(valid=0, known=False, sums=[None] * 6)
    return st


class LoopEngine:
    """Per-channel parameters (active and pending), state and the coefficient sets of the loop
    engine, and the processing of one lock_epoch_t at a time (in the order the engine takes
    them)."""

    def __init__(self, cfg=None):
        self.cfg = _resolve_cfg(cfg)
        self.num_channels = int(self.cfg["num_channels"])
        self.num_fingers = int(self.cfg["num_fingers"])
        self.loop_sets = SETS_PER_BAND * int(self.cfg["num_bands"])
        self.reset()

    # ---- host side -----------------------------------------------------------------------------
    def reset(self) -> None:
        """Reset of the unit: every state invalid, counters, coefficients and modes 0, no
        pending set. The parameter RAMs are not reset, so the model takes every channel's
        parameters as never written until the host writes them again."""
        self.coefs = [[(0, 0)] * NUM_COEFS for _ in range(self.loop_sets)]
        self.modes = [0] * self.loop_sets
        self.params = [default_params() for _ in range(self.num_channels)]
        self.written = [set() for _ in range(self.num_channels)]
        self.pending = [None] * self.num_channels
        self.state = [new_state() for _ in range(self.num_channels)]
        self.epochs = 0
        self.updates = 0
        self.switches = 0

    def set_coef(self, s: int, k: int, mant: int, shift: int) -> None:
        """Coefficient k (0..9) of set s."""
        if not (0 <= s < self.loop_sets and 0 <= k < NUM_COEFS):
            raise ValueError(f"no coefficient {k} in set {s}")
        if not (0 <= mant < 1 << COEF_MANT_WIDTH and 0 <= shift < 1 << COEF_SHIFT_WIDTH):
            raise ValueError(f"coefficient ({mant}, {shift}) out of range")
        row = list(self.coefs[s])
        row[k] = (int(mant), int(shift))
        self.coefs[s] = row

    def set_mode(self, s: int, mode: int) -> None:
        if not 0 <= s < self.loop_sets:
            raise ValueError(f"no set {s}")
        self.modes[s] = int(mode) & (MODE_FLL_WIDE | MODE_COH_SYM)

    def check_write(self, values: dict, groups) -> bool:
        """True when a WRITE of these groups with these values is accepted (fingers below NF,
        sets below LoopSets)."""
        if GROUP_CTRL in groups and any(values[f] >= self.num_fingers
                                        for f in ("fe", "fp", "fl")):
            return False
        if GROUP_PROF in groups and any(values[f] >= self.loop_sets
                                        for f in ("set_pull", "set_track", "set_long")):
            return False
        return True

    def write_params(self, chan: int, values: dict, groups=None, timing=TIMING_NOW,
                     at_epoch=0) -> None:
        """WRITE command: the fields of the given groups (default: the groups values touch) take
        the values given (a group's fields not given keep the values of the group they go
        into), into the active set (timing now) or the pending set (at the next host commit, at
        epoch at_epoch)."""
        self._check_chan(chan)
        unknown = set(values) - set(PARAM_FIELDS)
        if unknown:
            raise KeyError(f"unknown loop parameters {sorted(unknown)}")
        if groups is None:
            groups = {g for g, fields in GROUP_FIELDS.items() if set(fields) & set(values)}
        groups = set(groups)
        if timing == TIMING_NOW:
            merged = dict(self.params[chan], **{f: int(values[f]) for f in values})
            if not self.check_write(merged, groups):
                raise ValueError("a finger or set beyond the configuration")
            for g in groups:
                for f in GROUP_FIELDS[g]:
                    self.params[chan][f] = merged[f]
                self.written[chan].add(g)
            return
        if timing not in (TIMING_COMMIT, TIMING_EPOCH):
            raise ValueError(f"WRITE timing {timing}")
        pend = self.pending[chan] or {"groups": {}, "timing": timing, "at": 0}
        base = dict(self.params[chan])
        for g, vals in pend["groups"].items():
            base.update(vals)
        merged = dict(base, **{f: int(values[f]) for f in values})
        if not self.check_write(merged, groups):
            raise ValueError("a finger or set beyond the configuration")
        for g in groups:
            pend["groups"][g] = {f: merged[f] for f in GROUP_FIELDS[g]}
        pend["timing"] = timing
        pend["at"] = int(at_epoch) & MASK32
        self.pending[chan] = pend

    def reset_state(self, chan: int) -> None:
        """RESET command: the channel's next epoch is an initialization epoch."""
        self._check_chan(chan)
        self.state[chan]["valid"] = 0

    def _check_chan(self, chan: int) -> None:
        if not 0 <= chan < self.num_channels:
            raise ValueError(f"channel {chan} beyond num_channels")

    # ---- epoch processing ----------------------------------------------------------------------
    def process(self, epoch: dict, lock: dict | None = None) -> dict:
        """Process one epoch: an epoch_out_t dict with, as `lock`, its lock_info_t dict (status
        as the packed lock byte; None: all zero). Returns a dict with 'update' (loop_upd_t
        fields or None), 'record' (epoch_rec_in_t fields: epoch, band, pll_disc, fll_disc,
        dll_disc, lock) and 'trace' (intermediate values)."""
        lk = dict(zero_lock(), **(lock or {}))
        ep = epoch
        chan = int(ep["chan"])
        self._check_chan(chan)
        st = self.state[chan]
        flags = int(ep["flags"])
        idx = int(ep["epoch_idx"]) & MASK32
        self.epochs = min(self.epochs + 1, MASK32)
        trace = {}

        # Parameter switch.
        pend = self.pending[chan]
        if pend is not None:
            if pend["timing"] == TIMING_COMMIT:
                due = bool(flags & params.FLAG_SHADOW_HOST) or idx == 0
            else:
                due = ((idx - pend["at"]) & MASK32) < (1 << 31)
            if due:
                for g, vals in pend["groups"].items():
                    self.params[chan].update(vals)
                    self.written[chan].add(g)
                self.pending[chan] = None
                self.switches = min(self.switches + 1, MASK32)
                trace["switched"] = True
        prm = self.params[chan]
        written = self.written[chan]
        ctrl_known = GROUP_CTRL in written
        enable = int(prm["enable"]) if ctrl_known else 0
        override = int(prm["override"]) if ctrl_known else 0
        pilot = int(prm["pilot"])

        # Profile.
        status = int(lk["status"])
        locked = bool(status & (LOCK_OPT if prm["lock_sel"] else LOCK_PESS))
        if status & LOCK_FALSE or not locked:
            s_name, set_idx = "pull", prm["set_pull"]
        elif status & LOCK_BIT_SYNC:
            s_name, set_idx = "long", prm["set_long"]
        else:
            s_name, set_idx = "track", prm["set_track"]
        prof_known = GROUP_PROF in written and ctrl_known
        coefs = self.coefs[set_idx] if prof_known else None
        mode = self.modes[set_idx] if prof_known else 0
        fll_wide = int(bool(mode & MODE_FLL_WIDE))
        coh_sym = int(bool(mode & MODE_COH_SYM))

        # Initialization.
        fll_corr = int(lk["fll_corr"]) & 1
        init = (not st["valid"] or idx == 0 or bool(flags & params.FLAG_SHADOW_HOST)
                or bool(flags & params.FLAG_LATE_UPDATE) or not enable or bool(override)
                or bool(fll_corr))
        trace.update(init=init, set=set_idx, profile=s_name)
        if not init and not st["known"]:
            raise LoopUnknown(f"channel {chan}: state depends on unwritten parameters")
        if not init and not prof_known:
            raise LoopUnknown(f"channel {chan}: profile group never written")

        # Period inputs.
        fe, fp, fl = prm["fe"], prm["fp"], prm["fl"]
        own = [int(ep["acc_i"][fe]), int(ep["acc_q"][fe]), int(ep["acc_i"][fp]),
               int(ep["acc_q"][fp]), int(ep["acc_i"][fl]), int(ep["acc_q"][fl])]
        long_ = bool(coh_sym) and not init
        sums = list(st["sums"])
        full = st["full"]
        sym_end = int(lk["sym_end"]) & 1
        if not long_:
            inputs = own
            meas = not init
            full = 0
        else:
            if st["prev_sym_end"]:
                sums = own
                full = 1
            elif full:
                sums = [sat(a + b, ACC_WIDTH) for a, b in zip(sums, own)]
            inputs = sums
            meas = bool(sym_end and full)
        hold = long_ and not meas
        trace.update(long=long_, meas=meas, hold=hold, full=full)

        # Discriminators.
        e_p = e_f = e_d = 0
        th = d = 0
        usable = bool(st["rv"]) and not init
        if not hold:
            ie, qe, ip, qp, il, ql = inputs
            ipn, qpn = norm16(ip, qp)
            th = cordic_angle(ipn, qpn)
            e_p = phase_disc(th, pilot)
            if usable:
                d, e_f = freq_disc(th, st["thr"], pilot, fll_wide)
            e_d = dll_disc(ie, qe, il, ql)
        trace.update(th=th, d=d, e_p=e_p, e_f=e_f, e_d=e_d, usable=usable)

        # Carrier filter.
        hc = signed32(prm["carr_aid"])
        hk = signed32(prm["code_aid"])
        ratio = params.to_signed(int(prm["ratio"]), RATIO_WIDTH)
        fc = 0
        fk = 0
        new = dict(st)
        new["sums"] = sums
        new["full"] = full
        state_known = {GROUP_CTRL, GROUP_PROF, GROUP_AID} <= written
        if init:
            # The correction enters the base only where the carrier loop applies it (unit page,
            # "Carrier re-base": corr = fll_corr and enable and not override).
            applied = bool(fll_corr) and bool(enable) and not bool(override)
            corr = signed32(lk["carr_corr"]) if applied else 0
            new["bc"] = wrap(int(ep["carr_rate"]) - hc + corr, 32)
            new.update(p=0, w=0, a=0, yp=0, s=0, q=0, c=0)
        else:
            bc = st["bc"]
            n = min((int(ep["end_idx"]) - int(ep["start_idx"])) & ((1 << 48) - 1), SAMPLES_MAX)
            dd = sat(wrap(int(ep["carr_rate"]) - bc - hc, 32), 24)
            y = dd * n
            p, w, a, yp, s = st["p"], st["w"], st["a"], st["yp"], st["s"]
            p_s = signed32(p)
            m = p_s + ((w - y) >> 1)
            fpred = w - (a >> 17) - ((yp + y) >> 1)
            if long_:
                if st["prev_sym_end"]:
                    s = m
                elif full:
                    s = sat(s + m, S_WIDTH)
            p = (p + w - y) & MASK32
            w = sat(w + (a >> 16), W_WIDTH)
            yp = y
            q_state = st["q"]
            trace.update(n=n, D=dd, y=y, m=m, fp=fpred)
            if meas:
                if not long_:
                    mh = (m + (1 << 15)) >> 16
                else:
                    mq, sq = coefs[Q]
                    mh = (sat(s >> 16, 24) * mq) >> sq
                nu = wrap(th - mh, 16) if pilot else half_cycle(th - mh)
                if not long_ and usable:
                    fq = (fpred + (1 << 15)) >> 16
                    x = wrap(d - fq, 16)
                    qx = quarter(x)
                    if pilot or (fll_wide and qx != 0 and qx == q_state):
                        nf = x
                    else:
                        nf = half_cycle(x)
                    q_state = qx
                    trace.update(fq=fq, x=x, qx=qx)
                else:
                    nf = 0
                    q_state = 0
                p = (p + scaled(nu, *coefs[K1], 16)) & MASK32
                w = sat(w + scaled(nu, *coefs[K2], 16) + scaled(nf, *coefs[F2], 16), W_WIDTH)
                a = sat(a + scaled(nu, *coefs[K3], 32) + scaled(nf, *coefs[F3], 32), A_WIDTH)
                u1 = st["uc"] if st["up"] else int(ep["carr_rate"])
                trace.update(mh=mh, nu=nu, nf=nf, u1=u1)
                if u1 is None:
                    fc = None           # a hold update's words unknown (none since reset)
                else:
                    v1 = sat(wrap(u1 - bc - hc, 32), 24) * n
                    p2 = (p + w - v1) & MASK32
                    w2 = sat(w + (a >> 16), W_WIDTH)
                    pr = wrap((p2 + (1 << 15)) >> 16, 16)
                    pc = pr if pilot else half_cycle(pr)
                    v = sat(w2 + scaled(pc, *coefs[G], 16), W_WIDTH)
                    mw, sw = coefs[W]
                    fc = sat((sat(v >> 16, 24) * mw) >> sw, RATE_WIDTH)
                    trace.update(v1=v1, p2=p2, w2=w2, pr=pr, pc=pc, v=v)
            new.update(p=p, w=w, a=a, yp=yp, s=s, q=q_state)

        # Code filter.
        if meas:
            c = st["c"]
            c_new = sat(c + scaled(e_d, *coefs[D7], 20), C_WIDTH)
            fk = sat((((c + c_new) >> 1) + scaled(e_d, *coefs[D6], 20)) >> 20, RATE_WIDTH)
            new["c"] = c_new
        trace.update(fc=fc, fk=fk)

        # NCO words.
        carr_new = code_new = None
        if (init or meas) and fc is not None:
            bc = new["bc"]
            carr_new = wrap(bc + hc + fc, 32) & MASK32
            ka = ((hc + fc) * ratio) >> RATIO_FRAC_BITS
            if init:
                new["bk"] = min(max(int(ep["code_rate"]) - hk - ka, 0), MASK32)
            code_new = min(max(new["bk"] + hk + fk + ka, 0), CODE_RATE_MAX)
            trace.update(ka=ka, carr_new=carr_new, code_new=code_new)

        # Update.
        update = None
        overrun = bool(flags & params.FLAG_OVERRUN)
        if enable and not overrun:
            if override:
                if GROUP_OVR not in written:
                    raise LoopUnknown(f"channel {chan}: override words never written")
                words = (int(prm["code_ovr"]) & MASK32, int(prm["carr_ovr"]) & MASK32)
            elif hold:
                words = (st["uk"], st["uc"])        # None: no update written since reset
            else:
                if not state_known:
                    raise LoopUnknown(f"channel {chan}: aiding or profile never written")
                words = (code_new, carr_new)
            update = {"chan": chan, "gen": int(ep.get("gen", 0)),
                      "target_epoch": (idx + 2) & MASK32, "code_rate": words[0],
                      "carr_rate": words[1]}
            new.update(uk=words[0], uc=words[1], up=1)
            self.updates = min(self.updates + 1, MASK32)
        else:
            new["up"] = 0

        # FLL reference and symbol edge.
        if meas or init:
            new["thr"] = th
            new["rv"] = 0 if flags & params.FLAG_PARTIAL else 1
        new["prev_sym_end"] = sym_end
        new["valid"] = 1
        new["known"] = state_known
        self.state[chan] = new

        rec_lock = dict(lk)
        rec_lock["fll_corr"] = int(bool(fll_corr and enable and not override))
        record = {"epoch": dict(ep), "band": int(ep["band"]),
                  "pll_disc": e_p & MASK32 if ctrl_known else None,
                  "fll_disc": e_f & MASK32 if ctrl_known else None,
                  "dll_disc": e_d & MASK32 if ctrl_known else None,
                  "lock": rec_lock}
        return {"update": update, "record": record, "trace": trace}


# ---- Register window (0x0A000 .. 0x0AFFF) ------------------------------------------------------

LOOP_WINDOW = 0x0A000
REG_LOOP_CMD = 0x000
REG_LOOP_CMD_STATUS = 0x004
REG_STG_CTRL = 0x010
REG_STG_SETS = 0x014
REG_STG_RATIO = 0x01C
REG_STG_CARR_AID = 0x020
REG_STG_CODE_AID = 0x024
REG_STG_CARR_OVR = 0x028
REG_STG_CODE_OVR = 0x02C
REG_STG_AT_EPOCH = 0x030
REG_LOOP_RB = 0x040
LOOP_RB_WORDS = 16
REG_LOOP_EPOCHS = 0x080
REG_LOOP_UPDATES = 0x084
REG_LOOP_SWITCHES = 0x088
REG_COEF = 0x100
SET_STRIDE = 0x40
REG_SET_MODE = 0x28
STG_CTRL_RESET = 0x0000_2100

CMD_WRITE = 1
CMD_READ = 2
CMD_RESET = 3
CMD_READ_PENDING = 4

STATUS_BUSY = 1 << 0
STATUS_REFUSED = 1 << 1
STATUS_DONE = 1 << 2

PARAM_STAGING = (REG_STG_CTRL, REG_STG_SETS, REG_STG_RATIO, REG_STG_CARR_AID,
                 REG_STG_CODE_AID, REG_STG_CARR_OVR, REG_STG_CODE_OVR)
STAGING = PARAM_STAGING + (REG_STG_AT_EPOCH,)
STAGING_MASKS = {REG_STG_CTRL: 0x1777F, REG_STG_SETS: 0x777, REG_STG_RATIO: 0xFFFFF}
GROUP_REGS = {GROUP_CTRL: (REG_STG_CTRL,), GROUP_PROF: (REG_STG_SETS, REG_STG_RATIO),
              GROUP_AID: (REG_STG_CARR_AID, REG_STG_CODE_AID),
              GROUP_OVR: (REG_STG_CARR_OVR, REG_STG_CODE_OVR)}


def coef_reg(s: int, k: int) -> int:
    """Offset of COEF[s][k], coefficient k (0..9) of set s."""
    return REG_COEF + SET_STRIDE * s + 4 * k


def mode_reg(s: int) -> int:
    return REG_COEF + SET_STRIDE * s + REG_SET_MODE


def pack_coef(mant: int, shift: int) -> int:
    return (int(mant) & 0xFFFF) | ((int(shift) & 0x3F) << 16)


def pack_ctrl(prm: dict) -> int:
    return ((prm["enable"] & 1) | (prm["override"] & 1) << 1 | (prm["pilot"] & 1) << 2
            | (prm["band"] & 1) << 3 | (prm["fe"] & 7) << 4 | (prm["fp"] & 7) << 8
            | (prm["fl"] & 7) << 12 | (prm["lock_sel"] & 1) << 16)


def unpack_ctrl(word: int) -> dict:
    return {"enable": word & 1, "override": (word >> 1) & 1, "pilot": (word >> 2) & 1,
            "band": (word >> 3) & 1, "fe": (word >> 4) & 7, "fp": (word >> 8) & 7,
            "fl": (word >> 12) & 7, "lock_sel": (word >> 16) & 1}


def pack_sets(prm: dict) -> int:
    return (prm["set_pull"] & 7) | (prm["set_track"] & 7) << 4 | (prm["set_long"] & 7) << 8


def staging_words(prm: dict) -> dict:
    """Parameter staging register values (offset -> word) holding the parameters prm."""
    return {REG_STG_CTRL: pack_ctrl(prm), REG_STG_SETS: pack_sets(prm),
            REG_STG_RATIO: prm["ratio"] & 0xFFFFF,
            REG_STG_CARR_AID: prm["carr_aid"] & MASK32,
            REG_STG_CODE_AID: prm["code_aid"] & MASK32,
            REG_STG_CARR_OVR: prm["carr_ovr"] & MASK32,
            REG_STG_CODE_OVR: prm["code_ovr"] & MASK32}


def params_from_staging(words: dict) -> dict:
    prm = unpack_ctrl(words[REG_STG_CTRL])
    sets = words[REG_STG_SETS]
    prm.update(set_pull=sets & 7, set_track=(sets >> 4) & 7, set_long=(sets >> 8) & 7,
               ratio=words[REG_STG_RATIO] & 0xFFFFF,
               carr_aid=words[REG_STG_CARR_AID], code_aid=words[REG_STG_CODE_AID],
               carr_ovr=words[REG_STG_CARR_OVR], code_ovr=words[REG_STG_CODE_OVR])
    return prm


def cmd_word(op: int, chan: int, groups=(), timing: int = TIMING_NOW) -> int:
    """LOOP_CMD value: operation, channel and for WRITE the group mask and timing."""
    mask = 0
    for g in groups:
        mask |= 1 << g
    return (chan & 0xFF) | (op & 0xF) << 8 | (mask & 0xF) << 16 | (timing & 3) << 20


def _sext(value: int, width: int) -> int:
    return params.to_signed(value, width) & MASK32


def readback_words(st: dict, pending=None) -> list[int]:
    """LOOP_RB0..15 of a state dict (the fields above a word's range sign-extended) and the
    channel's pending set (None when empty)."""
    pend_bit = 0 if pending is None else 1
    pend_timing = 0 if pending is None else pending["timing"]
    if st["rv"] is None:
        # Only the valid flag and the pending mark are known before an epoch wrote the state:
        # RB0 is then given as (value, mask) of its known bits.
        rb0 = ((st["valid"] & 1) | pend_bit << 8 | (pend_timing & 3) << 9, 0x701)
    else:
        rb0 = ((st["valid"] & 1) | (st["rv"] & 1) << 1 | (st["q"] & 3) << 2
               | (st["up"] & 1) << 4 | (st["full"] & 1) << 5 | (st["prev_sym_end"] & 1) << 6
               | pend_bit << 8 | (pend_timing & 3) << 9 | (st["thr"] & 0xFFFF) << 16)

    def split(value, width):
        if value is None:
            return [None, None]
        value = int(value)
        return [value & MASK32, _sext(value >> 32, width - 32)]

    def word(value):
        return None if value is None else int(value) & MASK32

    return [rb0, word(st["bc"]), word(st["bk"]), word(st["p"]), *split(st["w"], W_WIDTH),
            *split(st["a"], A_WIDTH), *split(st["yp"], YP_WIDTH), *split(st["c"], C_WIDTH),
            word(st["uc"]), word(st["uk"]), *split(st["s"], S_WIDTH)]


def state_from_readback(words) -> dict:
    """State fields from LOOP_RB0..15 (signed where the state is)."""
    rb = [int(w) & MASK32 for w in words]

    def join(lo, hi, width):
        return params.to_signed(((hi & ((1 << (width - 32)) - 1)) << 32) | lo, width)

    return {"valid": rb[0] & 1, "rv": (rb[0] >> 1) & 1,
            "q": params.to_signed((rb[0] >> 2) & 3, 2), "up": (rb[0] >> 4) & 1,
            "full": (rb[0] >> 5) & 1, "prev_sym_end": (rb[0] >> 6) & 1,
            "pending": (rb[0] >> 8) & 1, "pending_timing": (rb[0] >> 9) & 3,
            "thr": params.to_signed(rb[0] >> 16, 16), "bc": rb[1], "bk": rb[2], "p": rb[3],
            "w": join(rb[4], rb[5], W_WIDTH), "a": join(rb[6], rb[7], A_WIDTH),
            "yp": join(rb[8], rb[9], YP_WIDTH), "c": join(rb[10], rb[11], C_WIDTH),
            "uc": rb[12], "uk": rb[13], "s": join(rb[14], rb[15], S_WIDTH)}


STATE_RB_FIELDS = ("valid", "rv", "q", "up", "full", "prev_sym_end", "thr", "bc", "bk", "p", "w",
                   "a", "yp", "c", "uc", "uk", "s")


class LoopRegs:
    """Transaction-level model of the register window on top of a LoopEngine.

    access(offset, write, wdata, wstrb) -> (rdata, error) for an offset within the window; a
    write needs the full strobe, a read carries wstrb = 0 on the register bus (any strobe is
    accepted for a read). A command completes at once (busy is never seen): the caller must
    wait for busy to clear in the design before its next access.
    """

    def __init__(self, engine: LoopEngine):
        self.engine = engine
        self.reset()

    def reset(self) -> None:
        self.staging = {off: 0 for off in STAGING}
        self.staging[REG_STG_CTRL] = STG_CTRL_RESET
        self.readback = [0] * LOOP_RB_WORDS
        self.status = 0

    def _set_index(self, off: int):
        """(set, coefficient index or 'mode') of a coefficient-area offset, else None."""
        eng = self.engine
        if REG_COEF <= off < REG_COEF + SET_STRIDE * eng.loop_sets:
            s, k = divmod(off - REG_COEF, SET_STRIDE)
            if k < 4 * NUM_COEFS:
                return s, k // 4
            if k == REG_SET_MODE:
                return s, "mode"
        return None

    def access(self, off: int, write: bool, wdata: int = 0, wstrb: int = 0xF):
        eng = self.engine
        if off % 4 or (write and wstrb != 0xF):
            return 0, True
        where = self._set_index(off)
        if off == REG_LOOP_CMD:
            if write:
                self._command(wdata)
            return 0, False
        if off == REG_LOOP_CMD_STATUS:
            return self.status, bool(write)
        if off in self.staging:
            if write:
                self.staging[off] = int(wdata) & STAGING_MASKS.get(off, MASK32)
            return self.staging[off], False
        if REG_LOOP_RB <= off < REG_LOOP_RB + 4 * LOOP_RB_WORDS:
            return self.readback[(off - REG_LOOP_RB) // 4], bool(write)
        if off == REG_LOOP_EPOCHS:
            return eng.epochs, bool(write)
        if off == REG_LOOP_UPDATES:
            return eng.updates, bool(write)
        if off == REG_LOOP_SWITCHES:
            return eng.switches, bool(write)
        if where is not None:
            s, k = where
            if k == "mode":
                if write:
                    eng.set_mode(s, wdata & 3)
                return eng.modes[s], False
            if write:
                eng.set_coef(s, k, wdata & 0xFFFF, (wdata >> 16) & 0x3F)
            mant, shift = eng.coefs[s][k]
            return pack_coef(mant, shift), False
        return 0, True

    def _command(self, word: int) -> None:
        eng = self.engine
        chan = word & 0xFF
        op = (word >> 8) & 0xF
        mask = (word >> 16) & 0xF
        timing = (word >> 20) & 3
        refused = (op not in (CMD_WRITE, CMD_READ, CMD_RESET, CMD_READ_PENDING)
                   or chan >= eng.num_channels
                   or (op == CMD_WRITE and (mask == 0 or timing == 3)))
        groups = {g for g in GROUP_FIELDS if mask >> g & 1}
        prm = params_from_staging(self.staging)
        if not refused and op == CMD_WRITE and not eng.check_write(prm, groups):
            refused = True
        if refused:
            self.status = STATUS_REFUSED
            return
        if op == CMD_WRITE:
            values = {f: prm[f] for g in groups for f in GROUP_FIELDS[g]}
            eng.write_params(chan, values, groups, timing, self.staging[REG_STG_AT_EPOCH])
        elif op == CMD_READ:
            self.staging.update(staging_words(eng.params[chan]))
            st = eng.state[chan]
            self.readback = readback_words(st, eng.pending[chan])
        elif op == CMD_READ_PENDING:
            pend = eng.pending[chan]
            if pend is not None:
                words = staging_words(dict(default_params(), **{
                    f: v for vals in pend["groups"].values() for f, v in vals.items()}))
                for g in pend["groups"]:
                    for off in GROUP_REGS[g]:
                        self.staging[off] = words[off]
        else:
            eng.reset_state(chan)
        self.status = STATUS_DONE


def hz_to_carr_word(hz: float, fs_hz: float) -> int:
    """Nearest carrier NCO word (cycles per sample x 2^32) of a frequency."""
    return int(round(hz * 2.0 ** 32 / fs_hz))


def carr_word_to_hz(word: int, fs_hz: float) -> float:
    return signed32(word) * fs_hz / 2.0 ** 32


def code_word(chip_rate_hz: float, fs_hz: float) -> int:
    """Nearest code NCO word (chips per sample x 2^32) of a chip rate."""
    return int(round(chip_rate_hz * 2.0 ** 32 / fs_hz))


def angle_cycles(units: int) -> float:
    """A discriminator value in 2^-16 cycle as cycles."""
    return int(units) / 2.0 ** 16


def atan_table_formula() -> tuple[int, ...]:
    """The table formula of the unit page, evaluated in floating point."""
    return tuple(int(math.floor(2 ** 18 * math.atan(2.0 ** -i) / (2 * math.pi) + 0.5))
                 for i in range(CORDIC_ITERS))
