"""Lock, C/N0, bit-sync and symbol unit: phase lock detectors, C/N0 estimate and code lock,
symbol timing (energy search or code), symbol extraction, false-frequency-lock detection and the
lock-change interrupt per processed epoch, bit-exact with integer arithmetic only (the numeric
specification of the lock unit page).

Per processed epoch of an enabled channel (k = epochs since the last restart, before this one):
  prompt      Ip, Qp = sat16(floor(acc[fp] / 2^ps))
  phase lock  Dp = floor(K2 |Ip| / 2^16) - |Qp|, F' = F + floor(K1 (16 Dp - F) / 2^16),
              good = F' > 0, pc/oc counters, pess' = good and pc' >= LP,
              opt' = good or (opt and oc' < LO)
  timing      mode 0 none; mode 1 sym_end = sync and k mod L = edge; mode 2 sym_end from the
              symbol position sp (sym_ofs at epoch 0)
  window      SI, SQ = sums of the last min(k + 1, M) prompts
  C/N0        block of M epochs (cut by a symbol end): W = sum Ip^2 + Qp^2, NBP = SI^2 + SQ^2,
              D = NBP - W, E = M W - NBP, smoothed Ds, Es (shift A), cn0 = usat16(cn0_ofs +
              dB(Ds) - dB(Es)) with the table logarithm, cn0_valid after CN0_MIN blocks,
              code_lock = cn0_valid and cn0 >= CL_THR
  bit sync    mode 1, k >= L: bins B[k mod L] of floor(NBP / 2^8) smoothed by BS, the round's
              best and second, a vote per round, NCONF stable rounds set sync and edge
  symbols     SS = sum of Ip over the symbol, sym_valid for a full symbol, sym_bit = SS < 0,
              sym_soft = sat16(floor(SS / 2^bitlen(L - 1)))
  false lock  drift fa = sum over full symbols of sgn(SS) (Qp - q_first) (q_first the Qp of
              the symbol's first epoch), fr = sum |SS|, a decision every NFL symbols:
              |fa| >= floor(fr / 2^FS) and code_lock_b (code lock before the epoch, 0 at a
              restart); correction +-corr when fl_auto
  interrupt   LOCK_STAT, LOCK_CHG under LOCK_IRQ_MASK, an event when a LOCK_IEN channel's
              LOCK_CHG bit goes from 0 to 1

The register window (LOCK_CMD with its staging registers, LOCK_RB readback, the global
parameters, LOCK_EPOCHS, LOCK_STAT, LOCK_CHG, LOCK_IEN) is modelled at transaction level by
LockRegs: a command completes at once, so a test waits for LOCK_CMD_STATUS.busy to clear before
its next access. Results are returned as the fields of lock_info_t (status as the packed lock
byte, sym_soft and carr_corr as signed integers).

Readings of the unit page where it leaves a choice (the RTL must agree or the page must say
otherwise):
  * LOCK_RB0's status byte is the status the channel's last epoch reported.
"""

from __future__ import annotations

import math
from collections import deque

from . import params

MASK32 = (1 << 32) - 1

# ---- Constants of the lock unit page ------------------------------------------------------------
LOCK_WINDOW = 0x0B000
MAX_WIN = 20
MAX_SYM = 20

# Table logarithm: EXP[p] = round(2560 p log10 2), MANT[j] = round(2560 log10(1 + (2j+1)/128)).
EXP = tuple(int(math.floor(2560.0 * p * math.log10(2.0) + 0.5)) for p in range(41))
MANT = tuple(int(math.floor(2560.0 * math.log10(1.0 + (2 * j + 1) / 128.0) + 0.5))
             for j in range(64))

# Register offsets (from LOCK_WINDOW).
REG_LOCK_CMD = 0x000
REG_LOCK_CMD_STATUS = 0x004
REG_STG_CTRL = 0x010
REG_STG_SYM = 0x014
REG_STG_CN0 = 0x018
REG_STG_CORR = 0x01C
REG_LOCK_RB = 0x040
LOCK_RB_WORDS = 4
REG_LOCK_K1 = 0x080
REG_LOCK_K2 = 0x084
REG_LOCK_CNT = 0x088
REG_CN0_CFG = 0x08C
REG_CL_THR = 0x090
REG_BSYNC_CFG = 0x094
REG_FLOCK_CFG = 0x098
REG_LOCK_IRQ_MASK = 0x09C
REG_LOCK_EPOCHS = 0x0A0
REG_LOCK_STAT = 0x100
REG_LOCK_CHG = 0x200
REG_LOCK_IEN = 0x280

STAGING = (REG_STG_CTRL, REG_STG_SYM, REG_STG_CN0, REG_STG_CORR)
STAGING_RESET = {REG_STG_CTRL: 0x0000_0100, REG_STG_SYM: 0x0000_1414, REG_STG_CN0: 0x0000_1E00,
                 REG_STG_CORR: 0}
STAGING_MASK = {REG_STG_CTRL: 0x001F_0737, REG_STG_SYM: 0x001F_1F1F, REG_STG_CN0: 0x0000_FFFF,
                REG_STG_CORR: MASK32}
GLOBAL_RESET = {REG_LOCK_K1: 0x0000_0653, REG_LOCK_K2: 0x0000_AA7F, REG_LOCK_CNT: 0x00F0_0032,
                REG_CN0_CFG: 0x0000_0403, REG_CL_THR: 0x0000_1900, REG_BSYNC_CFG: 0x0000_3256,
                REG_FLOCK_CFG: 0x0000_0432, REG_LOCK_IRQ_MASK: 0x0000_0037}
GLOBAL_MASK = {REG_LOCK_K1: 0xFFFF, REG_LOCK_K2: 0xFFFF, REG_LOCK_CNT: MASK32,
               REG_CN0_CFG: 0xFF07, REG_CL_THR: 0xFFFF, REG_BSYNC_CFG: 0xFFFF,
               REG_FLOCK_CFG: 0x0FFF, REG_LOCK_IRQ_MASK: 0x3F}

CMD_WRITE = 1
CMD_READ = 2
CMD_RESET = 3
STATUS_BUSY = 1
STATUS_REFUSED = 2
STATUS_DONE = 4

# lock_status_t bits (the epoch record's lock byte).
ST_OPT = 1 << 0
ST_PESS = 1 << 1
ST_CODE = 1 << 2
ST_CN0_VALID = 1 << 3
ST_SYNC = 1 << 4
ST_FALSE = 1 << 5

INFO_FIELDS = ("status", "cn0", "sym_end", "sym_valid", "sym_bit", "sym_soft", "fll_corr",
               "carr_corr")


class LockUnknown(ValueError):
    """A result that depends on parameters that were never written (the RAM is not reset)."""


# ---- Arithmetic of the unit page ----------------------------------------------------------------
def sat(value: int, bits: int) -> int:
    lo, hi = -(1 << (bits - 1)), (1 << (bits - 1)) - 1
    return lo if value < lo else hi if value > hi else value


def usat(value: int, bits: int) -> int:
    hi = (1 << bits) - 1
    return 0 if value < 0 else hi if value > hi else value


def db(x: int) -> int:
    """10 log10(x) x 2^8 by the table logarithm of the unit page (x >= 1, x < 2^41)."""
    if x < 1 or x >= 1 << 41:
        raise ValueError(f"dB of {x}")
    b = x.bit_length()
    j = (x >> (b - 7)) - 64 if b >= 7 else (x << (7 - b)) - 64
    return EXP[b - 1] + MANT[j]


def prompt_of(acc: int, ps: int) -> int:
    return sat(int(acc) >> ps, 16)


def signed32(word: int) -> int:
    word = int(word) & MASK32
    return word - (1 << 32) if word >> 31 else word


def zero_info() -> dict:
    return {f: 0 for f in INFO_FIELDS}


def default_params() -> dict:
    """Channel parameters as the staging registers' reset values give them."""
    return decode_staging(dict(STAGING_RESET))


def decode_staging(stg: dict) -> dict:
    ctrl, sym = stg[REG_STG_CTRL], stg[REG_STG_SYM]
    return {
        "enable": ctrl & 1, "fl_en": (ctrl >> 1) & 1, "fl_auto": (ctrl >> 2) & 1,
        "mode": (ctrl >> 4) & 3, "fp": (ctrl >> 8) & 7, "ps": (ctrl >> 16) & 0x1F,
        "win": sym & 0x1F, "sym_len": (sym >> 8) & 0x1F, "sym_ofs": (sym >> 16) & 0x1F,
        "cn0_ofs": stg[REG_STG_CN0] & 0xFFFF, "corr": signed32(stg[REG_STG_CORR]),
    }


def encode_staging(prm: dict) -> dict:
    """Staging register words {offset: word} of a parameter dict."""
    p = dict(default_params())
    p.update(prm)
    ctrl = (p["enable"] & 1) | (p["fl_en"] & 1) << 1 | (p["fl_auto"] & 1) << 2 \
        | (p["mode"] & 3) << 4 | (p["fp"] & 7) << 8 | (p["ps"] & 0x1F) << 16
    sym = (p["win"] & 0x1F) | (p["sym_len"] & 0x1F) << 8 | (p["sym_ofs"] & 0x1F) << 16
    return {REG_STG_CTRL: ctrl, REG_STG_SYM: sym, REG_STG_CN0: p["cn0_ofs"] & 0xFFFF,
            REG_STG_CORR: p["corr"] & MASK32}


def param_errors(prm: dict, num_fingers: int) -> list[str]:
    """Reasons a WRITE with these parameters is refused (empty: accepted)."""
    errs = []
    if prm["fp"] >= num_fingers:
        errs.append("fp at or above num_fingers")
    if prm["mode"] == 3:
        errs.append("mode 3")
    if not 2 <= prm["win"] <= MAX_WIN:
        errs.append("win outside 2..20")
    if not 1 <= prm["sym_len"] <= MAX_SYM:
        errs.append("sym_len outside 1..20")
    if prm["sym_ofs"] >= prm["sym_len"]:
        errs.append("sym_ofs at or above sym_len")
    if prm["mode"] == 1 and prm["win"] != prm["sym_len"]:
        errs.append("mode 1 with win != sym_len")
    return errs


def cn0_ofs_for(epoch_s: float) -> int:
    """The host's cn0_ofs for an epoch of epoch_s seconds: 10 log10(1 / T) x 2^8."""
    return int(round(10.0 * math.log10(1.0 / epoch_s) * 256.0))


def prompt_shift_for(sigma: float) -> int:
    """The unit page's example prompt shift for a noise deviation sigma per accumulator
    component: max(0, bitlen(sigma) - 9)."""
    return max(0, int(sigma).bit_length() - 9)


def corr_word(symbol_rate_hz: float, fs_hz: float) -> int:
    """The host's correction word: half the symbol rate in NCO-word units (signed)."""
    return int(round(0.5 * symbol_rate_hz / fs_hz * 2 ** 32))


# ---- Per-channel state --------------------------------------------------------------------------
class ChanState:
    """The state of one channel (restart values)."""

    def __init__(self, gen: int = 0):
        self.gen = gen
        self.k = 0                 # epochs processed since the restart
        self.F = 0
        self.pc = 0
        self.oc = 0
        self.opt = False
        self.pess = False
        self.hist = deque()        # the last M prompts (Ip, Qp)
        self.bc = 0
        self.W = 0
        self.nb = 0
        self.Ds = 0
        self.Es = 0
        self.cn0 = 0
        self.cn0_valid = False
        self.code_lock = False
        self.sync = False
        self.sp = 0
        self.edge = 0
        self.cand = 0
        self.stab = 0
        self.best = 0
        self.second = 0
        self.bidx = 0
        self.B = [None] * MAX_SYM  # bins: undefined until written
        self.SS = 0
        self.sc = 0
        self.fa = 0
        self.fr = 0
        self.fn = 0
        self.q_first = 0
        self.false_lock = False

    def status(self) -> int:
        return (ST_OPT * self.opt | ST_PESS * self.pess | ST_CODE * self.code_lock
                | ST_CN0_VALID * self.cn0_valid | ST_SYNC * self.sync
                | ST_FALSE * self.false_lock)


def _resolve_cfg(cfg) -> dict:
    if cfg is None:
        return dict(params.CFG_HANDSET)
    if isinstance(cfg, str):
        return dict(params.CONFIGS[cfg])
    return dict(cfg)


class LockUnit:
    """Global parameters, per-channel parameters and state, the interrupt registers, and the
    processing of one epoch at a time (in the order the unit takes them)."""

    def __init__(self, cfg=None):
        self.cfg = _resolve_cfg(cfg)
        self.num_channels = int(self.cfg["num_channels"])
        self.num_fingers = int(self.cfg["num_fingers"])
        self.reset()

    def reset(self) -> None:
        """The unit's reset: registers to their reset values, every channel marked for restart,
        the parameter RAM keeps its contents but no channel counts as written."""
        nc = self.num_channels
        self.globals = dict(GLOBAL_RESET)
        self.params = getattr(self, "params", [default_params() for _ in range(nc)])
        self.ever_written = getattr(self, "ever_written", [False] * nc)
        self.written = [False] * nc
        self.restart = [True] * nc
        self.state = [ChanState() for _ in range(nc)]
        self.stat = [0] * nc
        self.chg = [False] * nc
        self.ien = [False] * nc
        self.epochs_taken = 0
        self.events = 0            # evt_lock_o pulses
        self.event_log = []        # (chan, epoch_idx, epochs taken so far) of each event
        self.change_log = []       # (chan, epoch_idx, old status, new status) of each change

    # ---- global parameters ---------------------------------------------------------------------
    def g(self, name: str) -> int:
        gl = self.globals
        return {
            "K1": gl[REG_LOCK_K1] & 0xFFFF, "K2": gl[REG_LOCK_K2] & 0xFFFF,
            "LP": gl[REG_LOCK_CNT] & 0xFFFF, "LO": gl[REG_LOCK_CNT] >> 16,
            "A": gl[REG_CN0_CFG] & 7, "CN0_MIN": (gl[REG_CN0_CFG] >> 8) & 0xFF,
            "CL_THR": gl[REG_CL_THR] & 0xFFFF, "BS": gl[REG_BSYNC_CFG] & 0xF,
            "CM": (gl[REG_BSYNC_CFG] >> 4) & 0xF, "NCONF": (gl[REG_BSYNC_CFG] >> 8) & 0xFF,
            "NFL": gl[REG_FLOCK_CFG] & 0xFF, "FS": (gl[REG_FLOCK_CFG] >> 8) & 0xF,
            "MASK": gl[REG_LOCK_IRQ_MASK] & 0x3F,
        }[name]

    # ---- host commands ---------------------------------------------------------------------------
    def write_params(self, chan: int, prm: dict) -> None:
        """A WRITE command (the caller has checked param_errors)."""
        p = default_params()
        p.update(prm)
        self.params[chan] = p
        self.written[chan] = True
        self.ever_written[chan] = True
        self.restart[chan] = True

    def reset_state(self, chan: int) -> None:
        """A RESET command."""
        self.restart[chan] = True

    def readback(self, chan: int) -> list[int]:
        """LOCK_RB0..3 after a READ."""
        if self.restart[chan]:
            return [0] * LOCK_RB_WORDS
        st = self.state[chan]
        m = self.params[chan]["win"]
        return [
            st.status() | (st.cn0 << 16),
            st.F & MASK32,
            st.pc | (st.oc << 16),
            (st.k % m) | (st.edge << 8) | (st.cand << 16) | (st.stab << 24),
        ]

    # ---- one epoch -------------------------------------------------------------------------------
    def process(self, epoch: dict) -> dict:
        """lock_info_t fields of one epoch of its channel."""
        c = int(epoch["chan"])
        self.epochs_taken = min(self.epochs_taken + 1, MASK32)
        p = self.params[c]
        if not (self.written[c] and p["enable"]):
            self.restart[c] = True
            self._stat_update(c, 0, epoch)
            return zero_info()
        gen = int(epoch["gen"])
        restarting = self.restart[c] or int(epoch["epoch_idx"]) == 0 \
            or gen != self.state[c].gen
        if restarting:
            self.state[c] = ChanState(gen)
            self.restart[c] = False
        st = self.state[c]
        info = self._epoch(st, p, epoch, restarting)
        st.k += 1
        self._stat_update(c, info["status"], epoch)
        return info

    def _stat_update(self, c: int, status: int, epoch: dict) -> None:
        changed = (status ^ self.stat[c]) & self.g("MASK")
        if status != self.stat[c]:
            self.change_log.append((c, int(epoch["epoch_idx"]), self.stat[c], status))
        self.stat[c] = status
        if changed:
            if self.ien[c] and not self.chg[c]:
                self.events += 1
                self.event_log.append((c, int(epoch["epoch_idx"]), self.epochs_taken))
            self.chg[c] = True

    def _epoch(self, st: ChanState, p: dict, epoch: dict, restarting: bool) -> dict:
        g = self.g
        k = st.k
        fp, ps = p["fp"], p["ps"]
        ip = prompt_of(epoch["acc_i"][fp], ps)
        qp = prompt_of(epoch["acc_q"][fp], ps)
        info = zero_info()
        code_lock_b = st.code_lock     # status.code_lock of the last epoch, 0 at a restart
        sc_b = st.sc                   # the symbol's epoch count before the epoch

        # Phase lock detectors.
        dp = ((g("K2") * abs(ip)) >> 16) - abs(qp)
        f_new = st.F + ((g("K1") * (16 * dp - st.F)) >> 16)
        good = f_new > 0
        st.F = f_new
        st.pc = min(st.pc + 1, 65535) if good else 0
        st.oc = 0 if good else min(st.oc + 1, 65535)
        st.pess = good and st.pc >= g("LP")
        st.opt = good or (st.opt and st.oc < g("LO"))

        # Symbol timing (from the state before the epoch).
        mode, L, M = p["mode"], p["sym_len"], p["win"]
        if mode == 2 and restarting:
            st.sync = int(epoch["epoch_idx"]) == 0
            st.sp = p["sym_ofs"]
        sync_b = st.sync
        if mode == 1:
            sym_end = sync_b and (k % L == st.edge)
        elif mode == 2:
            sym_end = sync_b and (st.sp + 1 == L)
            st.sp = (0 if sym_end else st.sp + 1) if sync_b else 0
        else:
            sym_end = False
            st.sync = False

        # Window sums over the last min(k + 1, M) epochs.
        st.hist.append((ip, qp))
        if len(st.hist) > M:
            st.hist.popleft()
        si = sum(x for x, _ in st.hist)
        sq = sum(y for _, y in st.hist)

        # C/N0 block, estimate and code lock.
        w = (0 if st.bc == 0 else st.W) + ip * ip + qp * qp
        blk_end = st.bc + 1 == M
        st.bc = 0 if (blk_end or sym_end) else st.bc + 1
        st.W = w
        if blk_end:
            nbp = si * si + sq * sq
            d = nbp - w
            e = M * w - nbp
            if st.nb == 0:
                st.Ds, st.Es = d, e
            else:
                a = g("A")
                st.Ds += (d - st.Ds) >> a
                st.Es += (e - st.Es) >> a
            st.nb = min(st.nb + 1, 255)
            if st.Ds <= 0:
                st.cn0 = 0
            elif st.Es == 0:
                st.cn0 = 65535
            else:
                st.cn0 = usat(p["cn0_ofs"] + db(st.Ds) - db(st.Es), 16)
        st.cn0_valid = st.nb >= max(1, g("CN0_MIN"))
        st.code_lock = st.cn0_valid and st.cn0 >= g("CL_THR")

        # Bit synchronization by energy search (mode 1).
        if mode == 1 and k >= L:
            self._bit_search(st, k, L, si * si + sq * sq)

        # Symbol extraction.
        ss_sum = 0
        if sync_b:
            ss = st.SS + ip
            sc = min(st.sc + 1, 63)
            sym_valid = sym_end and sc == L
            if sym_valid:
                info["sym_bit"] = int(ss < 0)
                info["sym_soft"] = sat(ss >> (L - 1).bit_length(), 16)
            info["sym_end"] = int(sym_end)
            info["sym_valid"] = int(sym_valid)
            ss_sum = ss
            st.SS = 0 if sym_end else ss
            st.sc = 0 if sym_end else sc
        else:
            sym_valid = False
            st.SS = 0
            st.sc = 0

        # False-frequency-lock detection.
        q_first_b = st.q_first
        if sc_b == 0:
            st.q_first = qp
        active = p["fl_en"] and mode in (1, 2) and sync_b
        if active:
            if sym_end and sym_valid:
                dr = 0 if sc_b == 0 else (-1 if ss_sum < 0 else 1) * (qp - q_first_b)
                fa = st.fa + dr
                fr = st.fr + abs(ss_sum)
                fn = st.fn + 1
                if fn >= max(1, g("NFL")):
                    det = fr > 0 and abs(fa) >= (fr >> g("FS")) and code_lock_b
                    st.false_lock = det
                    if det and p["fl_auto"]:
                        info["fll_corr"] = 1
                        corr = p["corr"] if fa > 0 else -p["corr"]
                        info["carr_corr"] = signed32(corr)
                    st.fa = st.fr = st.fn = 0
                else:
                    st.fa, st.fr, st.fn = fa, fr, fn
            elif sym_end:
                st.fa = st.fr = st.fn = 0
        else:
            st.fa = st.fr = st.fn = 0
            st.false_lock = False

        info["status"] = st.status()
        info["cn0"] = st.cn0
        return info

    def _bit_search(self, st: ChanState, k: int, L: int, nbp: int) -> None:
        g = self.g
        h = k % L
        e = nbp >> 8
        if k < 2 * L:
            st.B[h] = e
        else:
            st.B[h] += (e - st.B[h]) >> g("BS")
        v = st.B[h]
        if h == 0:
            st.best, st.bidx, st.second = v, 0, 0
        elif v > st.best:
            st.second, st.best, st.bidx = st.best, v, h
        elif v > st.second:
            st.second = v
        if h == L - 1:
            vote = (st.best - st.second >= (st.best >> g("CM"))) and st.best > 0
            if vote and st.bidx == st.cand:
                st.stab = min(st.stab + 1, 255)
            elif vote:
                st.cand, st.stab = st.bidx, 1
            else:
                st.stab = 0
            if st.stab >= max(1, g("NCONF")):
                st.sync, st.edge = True, st.cand


class LockRegs:
    """Transaction-level model of the register window on top of a LockUnit.

    access(offset, write, wdata, wstrb) -> (rdata, error) for an offset within the window; a
    write needs the full strobe, a read carries wstrb = 0 (any strobe is accepted for a read).
    A command completes at once (busy is never seen): the caller waits for busy to clear in the
    design before its next access.
    """

    def __init__(self, unit: LockUnit):
        self.unit = unit
        self.reset()

    def reset(self) -> None:
        self.staging = dict(STAGING_RESET)
        self.rb = [0] * LOCK_RB_WORDS
        self.status = 0

    def words(self, per_word: int) -> int:
        return max(1, self.unit.num_channels // per_word)

    def access(self, off: int, write: bool, wdata: int = 0, wstrb: int = 0xF):
        u = self.unit
        nc = u.num_channels
        wdata &= MASK32
        if off % 4 or off < 0 or off >= 0x1000 or (write and wstrb != 0xF):
            return 0, True
        if off == REG_LOCK_CMD:
            if write:
                self._command(wdata)
            return 0, False
        if off == REG_LOCK_CMD_STATUS:
            return self.status, write
        if off in STAGING:
            if write:
                self.staging[off] = wdata & STAGING_MASK[off]
            return self.staging[off], False
        if REG_LOCK_RB <= off < REG_LOCK_RB + 4 * LOCK_RB_WORDS:
            return self.rb[(off - REG_LOCK_RB) // 4], write
        if off in GLOBAL_RESET:
            if write:
                u.globals[off] = wdata & GLOBAL_MASK[off]
            return u.globals[off], False
        if off == REG_LOCK_EPOCHS:
            return u.epochs_taken, write
        if REG_LOCK_STAT <= off < REG_LOCK_STAT + 4 * (nc // 4):
            w = (off - REG_LOCK_STAT) // 4
            return sum(u.stat[4 * w + i] << (8 * i) for i in range(4)), write
        if REG_LOCK_CHG <= off < REG_LOCK_CHG + 4 * self.words(32):
            w = (off - REG_LOCK_CHG) // 4
            chans = range(32 * w, min(32 * w + 32, nc))
            if write:
                for c in chans:
                    if (wdata >> (c - 32 * w)) & 1:
                        u.chg[c] = False
            return sum(int(u.chg[c]) << (c - 32 * w) for c in chans), False
        if REG_LOCK_IEN <= off < REG_LOCK_IEN + 4 * self.words(32):
            w = (off - REG_LOCK_IEN) // 4
            chans = range(32 * w, min(32 * w + 32, nc))
            if write:
                for c in chans:
                    u.ien[c] = bool((wdata >> (c - 32 * w)) & 1)
            return sum(int(u.ien[c]) << (c - 32 * w) for c in chans), False
        return 0, True

    def _command(self, word: int) -> None:
        u = self.unit
        chan, op = word & 0xFF, (word >> 8) & 0xF
        prm = decode_staging(self.staging)
        refused = op not in (CMD_WRITE, CMD_READ, CMD_RESET) or chan >= u.num_channels
        if op == CMD_WRITE and not refused:
            refused = bool(param_errors(prm, u.num_fingers))
        if refused:
            self.status = (self.status | STATUS_REFUSED) & ~STATUS_DONE
            return
        if op == CMD_WRITE:
            u.write_params(chan, prm)
        elif op == CMD_READ:
            if not u.ever_written[chan]:
                raise LockUnknown(f"READ of channel {chan}: parameters never written")
            self.staging = encode_staging(u.params[chan])
            self.rb = u.readback(chan)
        else:
            u.reset_state(chan)
        self.status = STATUS_DONE
