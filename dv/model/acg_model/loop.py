"""Tracking-loop engine: discriminators, loop filters and NCO write-back per processed epoch,
bit-exact with integer arithmetic only (the numeric specification of the loop unit page).

Per processed epoch of a channel:
  fingers     IP, QP (prompt), IE, QE (early), IL, QL (late) from the finger map fe, fp, fl
  normalize   N16(a, b): s = max(0, bitlen(max(|a|, |b|)) - 15), both shifted right by s
  PLL         e_p = ATAN2C(Ip, Qp, pilot), (Ip, Qp) = N16(IP, QP)
  FLL         cross = Ir Qp - Ip Qr, dot = Ir Ip + Qr Qp, e_f = ATAN2C(N16(cross, dot) as
              (dot, cross), pilot) when the reference (Ir, Qr, er, rv) is the previous epoch's
  DLL         e_d = (env(E) - env(L)) / (env(E) + env(L)) x 2^15, truncated towards zero, with
              env = max(M, M - floor(M/8) + floor(m/2)) and 16-bit operands of the divider
  ATAN2C      15-iteration vectoring CORDIC on 4x the input, angle in 2^-18 cycle wrapping at
              18 bits, result floor(Z / 4) in 2^-16 cycle; pilot = 0 turns a left half-plane
              vector by half a cycle first (Costas: data insensitive)
  filters     T_k(x) = floor(x M_k 2^20 / 2^S_k); A' = sat44(A + T1(e_p) + T2(e_f)),
              V' = sat52(V + floor((A + A') / 2) + T3(e_p) + T4(e_f)),
              FC = sat32(floor((floor((V + V') / 2) + T5(e_p)) / 2^20)),
              C' = sat52(C + T7(e_d)), FK = sat32(floor((floor((C + C') / 2) + T6(e_d)) / 2^20))
  write-back  carr_new = sat32(BC + HC + FC); code_new = clamp(BK + HK + FK +
              floor((HC + FC) R / 2^24), 0, CodeRateMax); an update for epoch_idx + 2 when
              enable and not overrun, carrying the override words when override is set
  state       initialization epochs (state not valid, epoch_idx 0, shadow_host, enable 0 or
              override 1) restart from A = V = C = 0, n = 0, no FLL reference and re-base
              BC, BK on the epoch's own NCO words; n saturates at 65535; the FLL reference is
              the epoch's normalized prompt, valid unless the epoch was partial
  profile     coefficient set set0 while n < n1, set1 while n < n2, else set2 (n before the
              epoch)

The register window (LOOP_CMD with its staging registers, LOOP_RB readback, the counters and
the coefficient table) is modelled at transaction level by LoopRegs: a command completes at
once, so a test waits for LOOP_CMD_STATUS.busy to clear before its next access. Values held
in the engine are two's-complement integers; updates and record fields are returned as the
unsigned bit patterns of their struct fields.
"""

from __future__ import annotations

import math

from . import params

MASK32 = (1 << 32) - 1

# ---- Constants of the loop unit page (acg_loop_pkg) --------------------------------------------
LOOP_SETS = 8
NUM_COEFS = 7
COEF_MANT_WIDTH = 16
COEF_SHIFT_WIDTH = 6
CORDIC_ITERS = 15
CORDIC_GUARD_BITS = 2
CORDIC_Z_WIDTH = 18
ERR_WIDTH = 16
NORM_WIDTH = 16
STATE_FRAC_BITS = 20
A_WIDTH = 44
V_WIDTH = 52
C_WIDTH = 52
RATE_WIDTH = 32
COUNT_MAX = (1 << 16) - 1
REF_EPOCH_MOD = 256
RATIO_WIDTH = 20
RATIO_FRAC_BITS = 24
DIV_WIDTH = 16
DIV_FRAC_BITS = 15
E_D_MAX = (1 << DIV_FRAC_BITS) - 1
CODE_RATE_MAX = params.CODE_RATE_MAX

# ATAN[i] = round(2^18 atan(2^-i) / (2 pi)), typed from the unit page.
ATAN_TABLE = (32768, 19344, 10221, 5188, 2604, 1303, 652, 326, 163, 81, 41, 20, 10, 5, 3)

# Carrier-to-code aiding ratios of the unit page (units of 2^-24).
RATIO_L1 = 10894      # 1/1540: GPS L1 C/A, Galileo E1
RATIO_L5 = 145888     # 1/115: GPS L5, Galileo E5a

# Write groups of a WRITE command (LOOP_CMD[19:16]) and the parameter fields of each.
GROUP_CTRL = 0
GROUP_PROF = 1
GROUP_AID = 2
GROUP_OVR = 3
GROUP_FIELDS = {
    GROUP_CTRL: ("enable", "override", "pilot", "band", "fe", "fp", "fl"),
    GROUP_PROF: ("set0", "set1", "set2", "n1", "n2", "ratio"),
    GROUP_AID: ("carr_aid", "code_aid"),
    GROUP_OVR: ("carr_ovr", "code_ovr"),
}
PARAM_FIELDS = tuple(f for g in sorted(GROUP_FIELDS) for f in GROUP_FIELDS[g])

# Coefficient k (1..7) is entry k - 1 of a set.
K_PHASE_ACCEL = 1   # e_p into A
K_FREQ_ACCEL = 2    # e_f into A
K_PHASE_VEL = 3     # e_p into V
K_FREQ_VEL = 4      # e_f into V
K_PHASE_OUT = 5     # e_p to the carrier output
K_CODE_OUT = 6      # e_d to the code output
K_CODE_VEL = 7      # e_d into C


# ---- Integer helpers ---------------------------------------------------------------------------

def sat(value: int, width: int) -> int:
    """sat_n: clamp to -2^(n-1) .. 2^(n-1) - 1."""
    lo = -(1 << (width - 1))
    hi = (1 << (width - 1)) - 1
    return min(max(int(value), lo), hi)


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


# ---- CORDIC arctangent -------------------------------------------------------------------------

def _wrap_z(z: int) -> int:
    half = 1 << (CORDIC_Z_WIDTH - 1)
    return ((z + half) & ((1 << CORDIC_Z_WIDTH) - 1)) - half


def atan2_cordic(x: int, y: int, pilot: int) -> int:
    """ATAN2C(x, y, pilot): angle of (x, y) in 2^-16 cycle (signed 16 bits).

    x and y are 16-bit signed. pilot = 1: four-quadrant, -0.5 .. 0.5 cycle; pilot = 0: a
    vector in the left half-plane is turned by half a cycle, giving atan(y/x) in +-0.25 cycle.
    """
    x = int(x)
    y = int(y)
    lim = 1 << (NORM_WIDTH - 1)
    if not (-lim <= x < lim and -lim <= y < lim):
        raise ValueError(f"CORDIC input ({x}, {y}) is not 16-bit signed")
    if x < 0:
        x0, y0 = -x, -y
        z = (1 << (CORDIC_Z_WIDTH - 1)) if pilot else 0
    else:
        x0, y0 = x, y
        z = 0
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


def phase_disc(ip: int, qp: int, pilot: int) -> int:
    """e_p of a normalized prompt."""
    return atan2_cordic(ip, qp, pilot)


def freq_disc(ir: int, qr: int, ip: int, qp: int, pilot: int) -> tuple[int, int, int]:
    """(e_f, cross, dot) of the reference prompt (ir, qr) and the prompt (ip, qp)."""
    cross = ir * qp - ip * qr
    dot = ir * ip + qr * qp
    cx, dt = norm16(cross, dot)
    return atan2_cordic(dt, cx, pilot), cross, dot


def dll_disc(ie: int, qe: int, il: int, ql: int) -> int:
    """e_d of the early and late accumulators."""
    return dll_ratio(envelope(ie, qe), envelope(il, ql))


# ---- Loop filters ------------------------------------------------------------------------------

def coef_term(x: int, mant: int, shift: int) -> int:
    """T_k(x) = floor(x M 2^20 / 2^S) in 2^-20 NCO-word units."""
    prod = int(x) * int(mant)
    shift = int(shift)
    if shift <= STATE_FRAC_BITS:
        return prod << (STATE_FRAC_BITS - shift)
    return prod >> (shift - STATE_FRAC_BITS)


def carrier_filter(a: int, v: int, terms: dict) -> tuple[int, int, int]:
    """(A', V', FC) from the state and the terms T1..T5 (dict keyed by k)."""
    a_new = sat(a + terms[1] + terms[2], A_WIDTH)
    v_new = sat(v + ((a + a_new) >> 1) + terms[3] + terms[4], V_WIDTH)
    fc = sat((((v + v_new) >> 1) + terms[5]) >> STATE_FRAC_BITS, RATE_WIDTH)
    return a_new, v_new, fc


def code_filter(c: int, terms: dict) -> tuple[int, int]:
    """(C', FK) from the state and the terms T6, T7."""
    c_new = sat(c + terms[7], C_WIDTH)
    fk = sat((((c + c_new) >> 1) + terms[6]) >> STATE_FRAC_BITS, RATE_WIDTH)
    return c_new, fk


def select_set(count: int, prm: dict) -> int:
    """Coefficient set of the pull-in profile for the epoch count n before the epoch."""
    if count < prm["n1"]:
        return prm["set0"]
    if count < prm["n2"]:
        return prm["set1"]
    return prm["set2"]


# ---- Host coefficient formulas (floating point; the engine does not compute them) -------------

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


def carrier_coefs(bp_hz: float, bf_hz: float, epoch_s: float, fs_hz: float,
                  third_order: bool = True) -> dict:
    """Coefficient values k = 1..5 of the FLL-assisted PLL for noise bandwidths Bp and Bf.

    third_order: third-order PLL with second-order FLL assist; else second-order PLL with
    first-order FLL assist. A zero bandwidth leaves that discriminator's coefficients 0.
    """
    sc = 2.0 ** 32 / fs_hz
    unit = sc / 2.0 ** 16
    if third_order:
        wp = bp_hz / 0.7845
        wf = bf_hz / 0.53
        return {1: wp ** 3 * epoch_s ** 2 * unit, 2: wf ** 2 * epoch_s * unit,
                3: 1.1 * wp ** 2 * epoch_s * unit, 4: 1.414 * wf * unit, 5: 2.4 * wp * unit}
    wp = bp_hz / 0.53
    wf = 4.0 * bf_hz
    return {1: 0.0, 2: 0.0, 3: wp ** 2 * epoch_s * unit, 4: wf * unit, 5: 1.414 * wp * unit}


def code_coefs(bc_hz: float, slope_chips: float, epoch_s: float, fs_hz: float,
               second_order: bool = False) -> dict:
    """Coefficient values k = 6, 7 of the DLL for the code noise bandwidth Bc and slope g."""
    sc = 2.0 ** 32 / fs_hz
    unit = slope_chips * sc / 2.0 ** 15
    if not second_order:
        return {6: 4.0 * bc_hz * unit, 7: 0.0}
    wc = bc_hz / 0.53
    return {6: 1.414 * wc * unit, 7: wc ** 2 * epoch_s * unit}


def coef_set(values: dict) -> list[tuple[int, int]]:
    """Seven (M, S) pairs of a coefficient set from values keyed by k (missing k: 0)."""
    return [coef_encode(values.get(k, 0.0)) for k in range(1, NUM_COEFS + 1)]


# ---- The engine --------------------------------------------------------------------------------

class LoopUnknown(ValueError):
    """An epoch whose result depends on parameters that were never written."""


def default_params() -> dict:
    """A parameter dict with every field 0 and the reset finger map (0, 1, 2)."""
    prm = {f: 0 for f in PARAM_FIELDS}
    prm.update(fe=0, fp=1, fl=2)
    return prm


def _resolve_cfg(cfg) -> dict:
    if cfg is None:
        return dict(params.CFG_HANDSET)
    if isinstance(cfg, str):
        return dict(params.CONFIGS[cfg])
    return dict(cfg)


class LoopEngine:
    """Per-channel parameters, state and coefficient table of the loop engine, and the
    processing of one epoch output at a time (in the order the engine processes them)."""

    def __init__(self, cfg=None):
        self.cfg = _resolve_cfg(cfg)
        self.num_channels = int(self.cfg["num_channels"])
        self.num_fingers = int(self.cfg["num_fingers"])
        self.coefs = [[(0, 0)] * NUM_COEFS for _ in range(LOOP_SETS)]
        self.params = [default_params() for _ in range(self.num_channels)]
        # Groups written since the model was created: the parameter RAMs are not reset.
        self.written = [set() for _ in range(self.num_channels)]
        self.state = [self._invalid_state() for _ in range(self.num_channels)]
        self.epochs = 0
        self.updates = 0

    @staticmethod
    def _invalid_state() -> dict:
        return {"valid": 0, "base_carr": 0, "base_code": 0, "a": 0, "v": 0, "c": 0, "count": 0,
                "ir": 0, "qr": 0, "er": 0, "rv": 0, "ref_known": False}

    # ---- host side -----------------------------------------------------------------------------
    def reset(self) -> None:
        """Reset of the unit: every state invalid, counters and coefficients 0. The parameter
        RAMs are not reset, so after a reset the model takes every channel's parameters as
        never written (no update) until the host writes them again."""
        self.coefs = [[(0, 0)] * NUM_COEFS for _ in range(LOOP_SETS)]
        self.params = [default_params() for _ in range(self.num_channels)]
        self.written = [set() for _ in range(self.num_channels)]
        for st in self.state:
            st["valid"] = 0
        self.epochs = 0
        self.updates = 0

    def set_coef(self, s: int, k: int, mant: int, shift: int) -> None:
        """Coefficient k (1..7) of set s."""
        if not (0 <= s < LOOP_SETS and 1 <= k <= NUM_COEFS):
            raise ValueError(f"no coefficient {k} in set {s}")
        if not (0 <= mant < 1 << COEF_MANT_WIDTH and 0 <= shift < 1 << COEF_SHIFT_WIDTH):
            raise ValueError(f"coefficient ({mant}, {shift}) out of range")
        row = list(self.coefs[s])
        row[k - 1] = (int(mant), int(shift))
        self.coefs[s] = row

    def write_params(self, chan: int, values: dict, groups=None) -> None:
        """WRITE command: the fields of the given groups (default: the groups values touch)
        take the values given; a group's fields not given keep their values."""
        self._check_chan(chan)
        unknown = set(values) - set(PARAM_FIELDS)
        if unknown:
            raise KeyError(f"unknown loop parameters {sorted(unknown)}")
        if groups is None:
            groups = {g for g, fields in GROUP_FIELDS.items() if set(fields) & set(values)}
        for g in groups:
            for f in GROUP_FIELDS[g]:
                if f in values:
                    self.params[chan][f] = int(values[f])
            self.written[chan].add(g)
        prm = self.params[chan]
        for f in ("fe", "fp", "fl"):
            if prm[f] >= self.num_fingers:
                raise ValueError(f"finger {f} = {prm[f]} is not below num_fingers")

    def reset_state(self, chan: int) -> None:
        """RESET command: the channel's next epoch is an initialization epoch."""
        self._check_chan(chan)
        self.state[chan]["valid"] = 0

    def _check_chan(self, chan: int) -> None:
        if not 0 <= chan < self.num_channels:
            raise ValueError(f"channel {chan} beyond num_channels")

    # ---- epoch processing ----------------------------------------------------------------------
    def process(self, epoch: dict) -> dict:
        """Process one epoch output (an epoch_out_t dict). Returns a dict with
        'update' (loop_upd_t fields or None), 'record' (epoch_rec_in_t fields: 'epoch' and
        band, pll_disc, fll_disc, dll_disc, cn0, lock) and 'trace' (intermediate values)."""
        chan = int(epoch["chan"])
        self._check_chan(chan)
        prm = self.params[chan]
        st = self.state[chan]
        written = self.written[chan]
        flags = int(epoch["flags"])
        epoch_idx = int(epoch["epoch_idx"]) & MASK32
        partial = bool(flags & params.FLAG_PARTIAL)
        overrun = bool(flags & params.FLAG_OVERRUN)
        shadow_host = bool(flags & params.FLAG_SHADOW_HOST)
        self.epochs = min(self.epochs + 1, MASK32)

        if GROUP_CTRL not in written:
            # Never-written control parameters: no update; the discriminators are unknown.
            self._record_state_unknown(st)
            return {"update": None, "record": self._record(epoch, None, None, None, None),
                    "trace": {"known": False}}

        acc_i = [int(v) for v in epoch["acc_i"]]
        acc_q = [int(v) for v in epoch["acc_q"]]
        pilot = int(prm["pilot"])
        ip, qp = norm16(acc_i[prm["fp"]], acc_q[prm["fp"]])
        init = (not st["valid"] or epoch_idx == 0 or shadow_host or not prm["enable"]
                or prm["override"])
        e_p = phase_disc(ip, qp, pilot)
        has_ref = (not init and st["rv"] and st["er"] == (epoch_idx - 1) % REF_EPOCH_MOD)
        if has_ref and not st["ref_known"]:
            raise LoopUnknown(f"channel {chan}: FLL reference never written")
        cross = dot = None
        if has_ref:
            e_f, cross, dot = freq_disc(st["ir"], st["qr"], ip, qp, pilot)
        else:
            e_f = 0
        e_d = dll_disc(acc_i[prm["fe"]], acc_q[prm["fe"]], acc_i[prm["fl"]], acc_q[prm["fl"]])

        if not init and not st.get("filter_known"):
            raise LoopUnknown(f"channel {chan}: filter state depends on unwritten parameters")
        if init:
            base_carr = signed32(epoch["carr_rate"])
            base_code = int(epoch["code_rate"]) & MASK32
            a = v = c = 0
            count = 0
        else:
            base_carr = st["base_carr"]
            base_code = st["base_code"]
            a, v, c, count = st["a"], st["v"], st["c"], st["count"]

        trace = {"known": True, "init": init, "ip": ip, "qp": qp, "e_p": e_p, "e_f": e_f,
                 "e_d": e_d, "cross": cross, "dot": dot, "base_carr": base_carr,
                 "base_code": base_code, "count": count}
        update = None
        need_filter = GROUP_PROF in written and GROUP_AID in written
        if need_filter:
            s = select_set(count, prm)
            coefs = self.coefs[s]
            errs = {1: e_p, 2: e_f, 3: e_p, 4: e_f, 5: e_p, 6: e_d, 7: e_d}
            terms = {k: coef_term(errs[k], *coefs[k - 1]) for k in range(1, NUM_COEFS + 1)}
            a_new, v_new, fc = carrier_filter(a, v, terms)
            c_new, fk = code_filter(c, terms)
            hc = signed32(prm["carr_aid"])
            hk = signed32(prm["code_aid"])
            carr_new = sat(base_carr + hc + fc, RATE_WIDTH)
            ka = ((hc + fc) * int(prm["ratio"])) >> RATIO_FRAC_BITS
            code_new = min(max(base_code + hk + fk + ka, 0), CODE_RATE_MAX)
            trace.update(set=s, terms=terms, a_new=a_new, v_new=v_new, c_new=c_new, fc=fc,
                         fk=fk, ka=ka, carr_new=carr_new, code_new=code_new)
        if prm["enable"] and not overrun:
            if prm["override"]:
                if GROUP_OVR not in written:
                    raise LoopUnknown(f"channel {chan}: override words never written")
                code_w = int(prm["code_ovr"]) & MASK32
                carr_w = int(prm["carr_ovr"]) & MASK32
            else:
                if not need_filter:
                    raise LoopUnknown(f"channel {chan}: profile or aiding never written")
                code_w = code_new
                carr_w = carr_new & MASK32
            update = {"chan": chan, "target_epoch": (epoch_idx + 2) & MASK32,
                      "code_rate": code_w, "carr_rate": carr_w}
            # The update carries the run generation of its epoch, when the epoch has one
            # (architecture page, "Run generation").
            if "gen" in epoch:
                update["gen"] = epoch["gen"]
            self.updates = min(self.updates + 1, MASK32)

        # State written after the epoch.
        if need_filter:
            st.update(a=a_new, v=v_new, c=c_new, filter_known=True)
        else:
            st.update(a=None, v=None, c=None, filter_known=False)
        st.update(valid=1, base_carr=base_carr, base_code=base_code,
                  count=min(count + 1, COUNT_MAX), ir=ip, qr=qp, er=epoch_idx % REF_EPOCH_MOD,
                  rv=int(not partial), ref_known=True)
        return {"update": update, "record": self._record(epoch, prm["band"], e_p, e_f, e_d),
                "trace": trace}

    def _record_state_unknown(self, st: dict) -> None:
        st.update(valid=1, ref_known=False, filter_known=False, a=None, v=None, c=None,
                  base_carr=None, base_code=None, count=None, ir=None, qr=None, er=None,
                  rv=None)

    @staticmethod
    def _record(epoch: dict, band, e_p, e_f, e_d) -> dict:
        def ext(x):
            return None if x is None else int(x) & MASK32
        return {"epoch": dict(epoch), "band": band, "pll_disc": ext(e_p), "fll_disc": ext(e_f),
                "dll_disc": ext(e_d), "cn0": 0, "lock": 0}


# ---- Register window (0x0A000 .. 0x0AFFF) ------------------------------------------------------

LOOP_WINDOW = 0x0A000
REG_LOOP_CMD = 0x000
REG_LOOP_CMD_STATUS = 0x004
REG_STG_CTRL = 0x010
REG_STG_SETS = 0x014
REG_STG_PULLIN = 0x018
REG_STG_RATIO = 0x01C
REG_STG_CARR_AID = 0x020
REG_STG_CODE_AID = 0x024
REG_STG_CARR_OVR = 0x028
REG_STG_CODE_OVR = 0x02C
REG_LOOP_RB = 0x040
LOOP_RB_WORDS = 10
REG_LOOP_EPOCHS = 0x080
REG_LOOP_UPDATES = 0x084
REG_COEF = 0x100
STG_CTRL_RESET = 0x0000_2100

CMD_WRITE = 1
CMD_READ = 2
CMD_RESET = 3

STATUS_BUSY = 1 << 0
STATUS_REFUSED = 1 << 1
STATUS_DONE = 1 << 2

STAGING = (REG_STG_CTRL, REG_STG_SETS, REG_STG_PULLIN, REG_STG_RATIO, REG_STG_CARR_AID,
           REG_STG_CODE_AID, REG_STG_CARR_OVR, REG_STG_CODE_OVR)


def coef_reg(s: int, k: int) -> int:
    """Offset of COEF[s][k-1], coefficient k (1..7) of set s."""
    return REG_COEF + 0x20 * s + 4 * (k - 1)


def pack_coef(mant: int, shift: int) -> int:
    return (int(mant) & 0xFFFF) | ((int(shift) & 0x3F) << 16)


def pack_ctrl(prm: dict) -> int:
    return ((prm["enable"] & 1) | (prm["override"] & 1) << 1 | (prm["pilot"] & 1) << 2
            | (prm["band"] & 1) << 3 | (prm["fe"] & 7) << 4 | (prm["fp"] & 7) << 8
            | (prm["fl"] & 7) << 12)


def unpack_ctrl(word: int) -> dict:
    return {"enable": word & 1, "override": (word >> 1) & 1, "pilot": (word >> 2) & 1,
            "band": (word >> 3) & 1, "fe": (word >> 4) & 7, "fp": (word >> 8) & 7,
            "fl": (word >> 12) & 7}


def pack_sets(prm: dict) -> int:
    return (prm["set0"] & 7) | (prm["set1"] & 7) << 4 | (prm["set2"] & 7) << 8


def pack_pullin(prm: dict) -> int:
    return (prm["n1"] & 0xFFFF) | (prm["n2"] & 0xFFFF) << 16


def staging_words(prm: dict) -> dict:
    """Staging register values (offset -> word) holding the parameters prm."""
    return {REG_STG_CTRL: pack_ctrl(prm), REG_STG_SETS: pack_sets(prm),
            REG_STG_PULLIN: pack_pullin(prm), REG_STG_RATIO: prm["ratio"] & 0xFFFFF,
            REG_STG_CARR_AID: prm["carr_aid"] & MASK32,
            REG_STG_CODE_AID: prm["code_aid"] & MASK32,
            REG_STG_CARR_OVR: prm["carr_ovr"] & MASK32,
            REG_STG_CODE_OVR: prm["code_ovr"] & MASK32}


def params_from_staging(words: dict) -> dict:
    prm = unpack_ctrl(words[REG_STG_CTRL])
    sets = words[REG_STG_SETS]
    pull = words[REG_STG_PULLIN]
    prm.update(set0=sets & 7, set1=(sets >> 4) & 7, set2=(sets >> 8) & 7, n1=pull & 0xFFFF,
               n2=(pull >> 16) & 0xFFFF, ratio=words[REG_STG_RATIO] & 0xFFFFF,
               carr_aid=words[REG_STG_CARR_AID], code_aid=words[REG_STG_CODE_AID],
               carr_ovr=words[REG_STG_CARR_OVR], code_ovr=words[REG_STG_CODE_OVR])
    return prm


def cmd_word(op: int, chan: int, groups=()) -> int:
    """LOOP_CMD value: operation, channel and for WRITE the group mask."""
    mask = 0
    for g in groups:
        mask |= 1 << g
    return (chan & 0xFF) | (op & 0xF) << 8 | (mask & 0xF) << 16


def _sext(value: int, width: int) -> int:
    return params.to_signed(value, width) & MASK32


def readback_words(st: dict) -> list[int]:
    """LOOP_RB0..9 of a state dict (the fields above a word's range sign-extended)."""
    rb0 = (st["valid"] & 1) | (st["rv"] & 1) << 1 | (st["er"] & 0xFF) << 8 \
        | (st["count"] & 0xFFFF) << 16
    v = int(st["v"])
    a = int(st["a"])
    c = int(st["c"])
    return [rb0, st["base_carr"] & MASK32, st["base_code"] & MASK32,
            v & MASK32, _sext(v >> 32, V_WIDTH - 32),
            a & MASK32, _sext(a >> 32, A_WIDTH - 32),
            c & MASK32, _sext(c >> 32, C_WIDTH - 32),
            (st["ir"] & 0xFFFF) | (st["qr"] & 0xFFFF) << 16]


def state_from_readback(words) -> dict:
    """State fields from LOOP_RB0..9 (A, V, C, BC signed)."""
    rb = [int(w) & MASK32 for w in words]
    return {"valid": rb[0] & 1, "rv": (rb[0] >> 1) & 1, "er": (rb[0] >> 8) & 0xFF,
            "count": rb[0] >> 16, "base_carr": signed32(rb[1]), "base_code": rb[2],
            "v": params.to_signed(((rb[4] & 0xFFFFF) << 32) | rb[3], V_WIDTH),
            "a": params.to_signed(((rb[6] & 0xFFF) << 32) | rb[5], A_WIDTH),
            "c": params.to_signed(((rb[8] & 0xFFFFF) << 32) | rb[7], C_WIDTH),
            "ir": params.to_signed(rb[9] & 0xFFFF, 16), "qr": params.to_signed(rb[9] >> 16, 16)}


class LoopRegs:
    """Transaction-level model of the register window on top of a LoopEngine.

    access(offset, write, wdata, wstrb) -> (rdata, error) for an offset within the window; a
    write needs the full strobe, a read carries wstrb = 0 on the register bus (any strobe is
    accepted for a read). A command completes at once (busy is never seen): the caller must wait for busy to clear in
    the design before its next access.
    """

    def __init__(self, engine: LoopEngine):
        self.engine = engine
        self.reset()

    def reset(self) -> None:
        self.staging = {off: 0 for off in STAGING}
        self.staging[REG_STG_CTRL] = STG_CTRL_RESET
        self.readback = [0] * LOOP_RB_WORDS
        self.status = 0

    def _coef_index(self, off: int):
        if REG_COEF <= off < REG_COEF + 0x20 * LOOP_SETS and off % 4 == 0:
            s, k = divmod(off - REG_COEF, 0x20)
            k //= 4
            if k < NUM_COEFS:
                return s, k + 1
        return None

    def access(self, off: int, write: bool, wdata: int = 0, wstrb: int = 0xF):
        eng = self.engine
        if off % 4 or (write and wstrb != 0xF):
            return 0, True
        coef = self._coef_index(off)
        if off == REG_LOOP_CMD:
            if write:
                self._command(wdata)
            return 0, False
        if off == REG_LOOP_CMD_STATUS:
            return self.status, bool(write)
        if off in self.staging:
            if write:
                self.staging[off] = self._mask_staging(off, wdata)
            return self.staging[off], False
        if REG_LOOP_RB <= off < REG_LOOP_RB + 4 * LOOP_RB_WORDS:
            return self.readback[(off - REG_LOOP_RB) // 4], bool(write)
        if off == REG_LOOP_EPOCHS:
            return eng.epochs, bool(write)
        if off == REG_LOOP_UPDATES:
            return eng.updates, bool(write)
        if coef is not None:
            s, k = coef
            if write:
                eng.set_coef(s, k, wdata & 0xFFFF, (wdata >> 16) & 0x3F)
            mant, shift = eng.coefs[s][k - 1]
            return pack_coef(mant, shift), False
        return 0, True

    @staticmethod
    def _mask_staging(off: int, wdata: int) -> int:
        masks = {REG_STG_CTRL: 0x777F, REG_STG_SETS: 0x777, REG_STG_PULLIN: MASK32,
                 REG_STG_RATIO: 0xFFFFF}
        return int(wdata) & masks.get(off, MASK32)

    def _command(self, word: int) -> None:
        eng = self.engine
        chan = word & 0xFF
        op = (word >> 8) & 0xF
        mask = (word >> 16) & 0xF
        refused = (op not in (CMD_WRITE, CMD_READ, CMD_RESET) or chan >= eng.num_channels
                   or (op == CMD_WRITE and mask == 0))
        if refused:
            self.status = STATUS_REFUSED
            return
        if op == CMD_WRITE:
            prm = params_from_staging(self.staging)
            groups = {g for g in GROUP_FIELDS if mask >> g & 1}
            values = {f: prm[f] for g in groups for f in GROUP_FIELDS[g]}
            eng.write_params(chan, values, groups)
        elif op == CMD_READ:
            self.staging.update(staging_words(eng.params[chan]))
            st = eng.state[chan]
            if any(st[k] is None for k in ("a", "v", "c", "base_carr")):
                raise LoopUnknown(f"channel {chan}: state not known to the model")
            self.readback = readback_words(st)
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
