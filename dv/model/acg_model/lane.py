"""Correlator lane: the rearranged correlator of the specification, epoch by epoch, bit-exact.

Per epoch of one channel:
  windows     pre-integration windows of N = preint_samples samples counted from the epoch's
              first sample (the channel's start sample in a partial first epoch); the last
              window holds M = n mod N samples when the boundary (or an overrun) cuts it; the
              boundary sample opens the next epoch's first window
  wipe-off    u_f(w) = sum_{n in w} F_f(n) s(n), complex and exact
  carrier     theta (32 bits) advances by the signed carr_rate per sample modulo 2^32,
              carr_cycles counts the wraps in the rate's direction; window w of M samples from
              sample n0 uses the phase of its centre,
              theta_c = theta(n0) + q carr_rate + r floor(carr_rate / 2) mod 2^32,
              q = floor((M - 1) / 2), r = (M - 1) mod 2, and the table entry k = theta_c[31:26]:
              c = COS[k], s = SIN[k] with COS[k] = round(63 cos(2 pi (k + 0.5) / 64)), SIN[k]
              likewise (half away from zero)
  mixing      m_I = u_I c + u_Q s, m_Q = u_Q c - u_I s, exact
  accumulate  per finger, window by window in sample order, acc = sat(acc + m) in a 32-bit
              register with saturation to +-(2^31 - 1); a saturation sets acc_overflow
  boundary    the epoch ends at the first sample whose code phase starts the period that
              completes epoch_periods periods; epoch_out_t carries the NCO state at that end
              sample (reached with the old rates), then the shadow for the boundary applies

Timing contract as the model takes it (epochs, never cycles): shadows[(e, shadow)] applies at
boundary B_e (the opening of epoch e); at B_e, in this order: a host commit applies (flag
shadow_host); else, at the boundary right after one where a host commit applied, nothing; else
a loop update targeted at epoch e applies (flag shadow_loop) unless e is listed as late (its
update arrived after the boundary); else a loop-closed channel from epoch 2 on gets late_update
and keeps its NCO words.
"""

from __future__ import annotations

import math

import numpy as np

from . import params
from .codegen import ReplicaGen, chan_cfg_errors, finger_weights_from_profile

MASK32 = (1 << 32) - 1


def _round_half_away(x: float) -> int:
    frac = abs(x) - math.floor(abs(x))
    if abs(frac - 0.5) < 1e-9:
        raise ArithmeticError("table entry too close to a rounding tie for floating point")
    return int(math.floor(abs(x) + 0.5)) * (1 if x >= 0 else -1)


def carrier_tables() -> tuple[np.ndarray, np.ndarray]:
    """(COS, SIN) tables of the specification's formula, 64 entries of |value| <= 63."""
    n = params.CARR_TABLE_SIZE
    cos_t = [_round_half_away(params.CARR_AMP * math.cos(2 * math.pi * (k + 0.5) / n))
             for k in range(n)]
    sin_t = [_round_half_away(params.CARR_AMP * math.sin(2 * math.pi * (k + 0.5) / n))
             for k in range(n)]
    return np.array(cos_t, dtype=np.int64), np.array(sin_t, dtype=np.int64)


COS_TABLE, SIN_TABLE = carrier_tables()


class CarrierNco:
    """32-bit carrier phase with a signed rate and the whole-cycle counter."""

    def __init__(self, phase: int, rate: int, cycles: int = 0):
        self.phase = int(phase) & MASK32
        self.rate = params.to_signed(int(rate), params.CARR_RATE_WIDTH)
        self.cycles = int(cycles)

    def set_rate(self, rate: int) -> None:
        self.rate = params.to_signed(int(rate), params.CARR_RATE_WIDTH)

    def span(self, n: int) -> np.ndarray:
        """Phases of the next n samples (int64 in 0 .. 2^32-1); advances by n samples."""
        theta = self.phase + np.arange(n, dtype=np.int64) * self.rate
        end = self.phase + n * self.rate
        self.cycles += end >> 32          # floor: +1 per upward wrap, -1 per downward wrap
        self.phase = end & MASK32
        return theta & MASK32


def saturating_sum(acc: int, incs: np.ndarray) -> tuple[int, bool]:
    """Add increments one at a time with saturation to +-(2^31 - 1); (result, saturated)."""
    lim = params.ACC_MAX
    if len(incs) == 0:
        return acc, False
    path = acc + np.cumsum(incs)
    if np.all(np.abs(path) <= lim):
        return int(path[-1]), False
    saturated = False
    for v in incs.tolist():
        acc += v
        if acc > lim:
            acc, saturated = lim, True
        elif acc < -lim:
            acc, saturated = -lim, True
    return acc, saturated


def _resolve_cfg(cfg) -> dict:
    if cfg is None:
        return dict(params.CFG_HANDSET)
    if isinstance(cfg, str):
        return dict(params.CONFIGS[cfg])
    return dict(cfg)


class LaneModel:
    """Transaction-level model of a correlator lane running one channel at a time.

    cfg: acg_cfg fields (a dict, 'handset', 'wearable' or None for the handset); lane_samples,
    comp_bits and num_fingers override it.
    """

    def __init__(self, cfg=None, lane_samples: int | None = None, comp_bits: int | None = None,
                 num_fingers: int | None = None, loop_present: bool = False,
                 preint_samples: int | None = None):
        self.cfg = _resolve_cfg(cfg)
        for name, value in (("lane_samples", lane_samples), ("sbuf_comp_bits", comp_bits),
                            ("num_fingers", num_fingers), ("preint_samples", preint_samples)):
            if value is not None:
                self.cfg[name] = value
        self.lane_samples = int(self.cfg["lane_samples"])
        self.comp_bits = int(self.cfg["sbuf_comp_bits"])
        self.num_fingers = int(self.cfg["num_fingers"])
        self.preint_samples = int(self.cfg["preint_samples"])
        self.loop_present = loop_present
        if self.lane_samples not in (4, 8):
            raise ValueError("lane_samples must be 4 or 8")
        if self.num_fingers not in (4, 8):
            raise ValueError("num_fingers must be 4 or 8")
        # N = L * W with W a power of two from 1 to num_fingers (acg_cfg_t, preint_samples).
        frames = self.preint_samples // self.lane_samples
        if (self.preint_samples % self.lane_samples or frames & (frames - 1)
                or not 1 <= frames <= self.num_fingers):
            raise ValueError("preint_samples must be lane_samples times a power of two of at "
                             "most num_fingers")

    def chan_cfg_errors(self, chan_cfg: dict, shadow: dict) -> list[str]:
        return chan_cfg_errors(chan_cfg, shadow, self.cfg, self.loop_present)

    def run_channel(self, samples_i, samples_q, chan_cfg: dict, chan_start: dict, shadows,
                    profiles, mcode=None, n_epochs: int = 1, *, chan: int = 0,
                    base_idx: int = 0, loop_updates=None, late_epochs=(),
                    overrun_idx: int | None = None) -> list[dict]:
        """Epoch outputs (epoch_out_t fields) of one channel from its START.

        samples_i/q: band samples, element k being band sample base_idx + k.
        shadows: [(epoch, chan_shadow_t dict), ...]; the first entry must be (0, shadow), the
        shadow written by START; later entries are host SHADOW commits applying at boundary
        B_epoch (a further epoch-0 entry is a commit while starting, applying at the start).
        A commit may leave out fields, which then keep their values.
        profiles: profile index -> list of num_fingers finger functions.
        loop_updates: [(target_epoch, {code_rate, carr_rate}), ...] of the loop engine.
        late_epochs: epochs whose loop update arrived after their opening boundary: it is
        never applied; a loop-closed channel (chan_cfg loop_closed) gets late_update at every
        boundary from epoch 2 on that takes neither a host commit nor a loop update, and is
        not the boundary right after a host commit's.
        overrun_idx: first sample of the group that the buffer returns as SbufOverrun; the
        epoch containing it is emitted up to it with the overrun flag, and the channel stops.
        Returns up to n_epochs outputs; fewer when the samples end before an epoch closes.
        """
        shadows = list(shadows)
        if not shadows or shadows[0][0] != 0:
            raise ValueError("shadows must start with (0, START shadow)")
        shadow = dict(shadows[0][1])
        host_at = {}
        for epoch, commit in shadows[1:]:
            host_at.setdefault(int(epoch), {}).update(commit)
        loop_at = {}
        for target, upd in (loop_updates or []):
            if int(target) < 1:
                raise ValueError("a loop update targets a boundary after the start")
            loop_at[int(target)] = dict(upd)
        late = {int(e) for e in late_epochs}
        loop_closed = bool(int(chan_cfg.get("loop_closed", 0)))

        flags = 0
        if not (int(chan_start["code_chip"]) == 0 and int(chan_start["code_frac"]) == 0
                and int(chan_start["period_idx"]) == 0):
            flags |= params.FLAG_PARTIAL
        start_commit = 0 in host_at
        if start_commit:
            shadow.update(host_at.pop(0))
            flags |= params.FLAG_SHADOW_HOST
        missing = {"code_rate", "carr_rate", "profile", "tap_spacing"} - set(shadow)
        if missing:
            raise ValueError(f"START shadow lacks {sorted(missing)}")
        errors = self.chan_cfg_errors(chan_cfg, shadow)
        if errors:
            raise ValueError("configuration enters ChanCfgError: " + "; ".join(errors))

        gen = ReplicaGen(chan_cfg, chan_start, shadow, mcode)
        nco = CarrierNco(int(chan_start["carr_phase"]), int(shadow["carr_rate"]))
        profile = int(shadow["profile"])
        samples_i = np.asarray(samples_i, dtype=np.int64)
        samples_q = np.asarray(samples_q, dtype=np.int64)
        lim = (1 << (self.comp_bits - 1)) - 1
        outputs = []
        epoch = 0
        epoch_start = gen.next_idx
        while len(outputs) < n_epochs:
            length = gen.samples_to_boundary()
            if length is None:
                break  # a zero code rate never reaches a boundary
            end = epoch_start + length
            overrun = overrun_idx is not None and overrun_idx < end
            if overrun:
                if overrun_idx < epoch_start or (overrun_idx - epoch_start) % self.lane_samples:
                    raise ValueError("overrun_idx must be a group start of the open epoch")
                end = overrun_idx
            lo = epoch_start - base_idx
            hi = end - base_idx
            if lo < 0 or hi > len(samples_i):
                break  # the samples end before the epoch closes
            s_i = samples_i[lo:hi]
            s_q = samples_q[lo:hi]
            if s_i.size and (np.abs(s_i).max() > lim or np.abs(s_q).max() > lim):
                raise ValueError(f"samples outside +-{lim} for sbuf_comp_bits {self.comp_bits}")
            weights = finger_weights_from_profile(profiles[profile], self.num_fingers)
            code_rate_used = gen.code_rate
            carr_rate_used = nco.rate
            acc_i, acc_q, saturated = self._correlate(gen, nco, weights, s_i, s_q)
            if saturated:
                flags |= params.FLAG_ACC_OVERFLOW
            if overrun:
                flags |= params.FLAG_OVERRUN
            outputs.append({
                "chan": chan,
                "epoch_idx": epoch & ((1 << params.EPOCH_IDX_WIDTH) - 1),
                "start_idx": epoch_start,
                "end_idx": end,
                "flags": flags,
                "code_chip": gen.code_chip,
                "code_frac": gen.code_frac,
                "carr_phase": nco.phase,
                "carr_cycles": nco.cycles & MASK32,
                "code_rate": code_rate_used,
                "carr_rate": carr_rate_used & MASK32,
                "acc_i": acc_i,
                "acc_q": acc_q,
            })
            if overrun:
                break
            # Boundary B_{epoch+1}: apply what the timing contract gives it, in its order.
            epoch += 1
            epoch_start = end
            flags = 0
            if epoch in host_at:
                # Fields a commit leaves out keep the values in force.
                commit = host_at[epoch]
                gen.apply_shadow(commit)
                if "carr_rate" in commit:
                    nco.set_rate(commit["carr_rate"])
                if "profile" in commit:
                    profile = int(commit["profile"])
                    if profile >= self.cfg["num_profiles"]:
                        raise ValueError("host shadow selects a profile beyond num_profiles")
                flags |= params.FLAG_SHADOW_HOST
            elif (epoch - 1) in host_at or (epoch == 1 and start_commit):
                # The boundary after a host commit's applies no loop update and is not late: that
                # update was computed from the epoch before the commit (doc/architecture.rst,
                # "Host shadow commits"; a commit applied at the start counts as at B_0).
                pass
            elif epoch in loop_at and epoch not in late:
                upd = loop_at[epoch]
                gen.apply_shadow({"code_rate": upd["code_rate"]})
                nco.set_rate(upd["carr_rate"])
                flags |= params.FLAG_SHADOW_LOOP
            elif loop_closed and epoch >= 2:
                flags |= params.FLAG_LATE_UPDATE
        return outputs

    def _correlate(self, gen: ReplicaGen, nco: CarrierNco, weights: np.ndarray,
                   s_i: np.ndarray, s_q: np.ndarray):
        """Accumulators of one epoch's samples (or of its part up to an overrun)."""
        n = len(s_i)
        fingers = weights.shape[0]
        rate = nco.rate
        rep = gen.generate(n, weights)
        theta = nco.span(n)
        if n == 0:
            return [0] * fingers, [0] * fingers, False
        f_val = rep["fingers"]
        win_starts = np.arange(0, n, self.preint_samples)
        count = np.diff(np.append(win_starts, n))            # M of every window
        u_i = np.add.reduceat(f_val * s_i, win_starts, axis=1)
        u_q = np.add.reduceat(f_val * s_q, win_starts, axis=1)
        # Window centre: theta(n0) + q rate + r floor(rate / 2), q = (M-1) >> 1, r = (M-1) & 1.
        q = (count - 1) >> 1
        r = (count - 1) & 1
        theta_c = (theta[win_starts] + q * rate + r * (rate >> 1)) & MASK32
        k = theta_c >> (32 - params.CARR_TABLE_IDX_WIDTH)
        c = COS_TABLE[k]
        s = SIN_TABLE[k]
        m_i = u_i * c + u_q * s
        m_q = u_q * c - u_i * s
        acc_i = []
        acc_q = []
        saturated = False
        for f in range(fingers):
            vi, si = saturating_sum(0, m_i[f])
            vq, sq = saturating_sum(0, m_q[f])
            acc_i.append(vi)
            acc_q.append(vq)
            saturated |= si or sq
        return acc_i, acc_q, saturated


def run_channel(samples_i, samples_q, chan_cfg, chan_start, shadows, profiles, mcode=None,
                n_epochs=1, cfg=None, **kwargs) -> list[dict]:
    """LaneModel(cfg).run_channel(...) in one call."""
    return LaneModel(cfg).run_channel(samples_i, samples_q, chan_cfg, chan_start, shadows,
                                      profiles, mcode, n_epochs, **kwargs)
