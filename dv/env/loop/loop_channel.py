"""Closed-loop channel of the tracking-loop checks: a lane's epochs formed at the accumulator level
from a tracked signal (acg_indep.corr_float) and the NCO words a loop writes back, with the
timing contract (the words computed from epoch e take effect at the start of epoch e + 2).

The channel keeps the replica's carrier and code phase in floating point and runs on integer
NCO words (carrier: cycles per sample x 2^32, signed; code: chips per sample x 2^32), so that
the bit-exact model and the floating-point loop drive it the same way. An epoch ends at the
first sample whose replica code phase completes ``epoch_periods`` code periods. Each epoch gives
the epoch output fields the loop engine reads (accumulators of num_fingers fingers rounded to
32-bit integers, the words used, the epoch index, start and end indices, flags) and the truth
at the epoch's middle: the carrier phase error (received minus replica, cycles), the carrier
frequency error (Hz) and the code error (received minus replica, chips).

Fingers: 0 early (replica code phase + Dc/2), 1 prompt, 2 late (- Dc/2); the others sit half a
chip further out than the late one and carry only noise for the loop.

Updates are applied as the channel state RAM and the lane apply them: one of another run
generation is dropped, a host commit overrides the update for its own boundary, and the update
for the boundary right after a commit is stale and dropped (the unit page's "Stale updates").
The lock results the engine reads come from LockSource, a stand-in for the lock unit: the phase
lock detectors of the tracking-loop thesis (section 3.7.1) on the prompts, bit synchronization
from a given epoch with the symbol ends at the true bit edges, and false-lock corrections at
given epochs.
"""

from __future__ import annotations

import math

import numpy as np

from acg_indep.corr_float import CA_CHIP_HZ, L1_HZ, TrackedSignal, random_bits

FS_HZ = 4.092e6
MASK32 = (1 << 32) - 1
ACC_MAX = (1 << 31) - 1
FLAG_PARTIAL = 1 << 6
FLAG_SHADOW_HOST = 1 << 3
CA_RATIO = CA_CHIP_HZ / L1_HZ


def hz_word(hz: float, fs: float = FS_HZ) -> int:
    """Nearest NCO word (units per sample x 2^32) of a rate in Hz (unsigned bit pattern)."""
    return int(round(hz / fs * 2.0 ** 32)) & MASK32


def word_hz(word: int, fs: float = FS_HZ) -> float:
    w = int(word) & MASK32
    if w >> 31:
        w -= 1 << 32
    return w * fs / 2.0 ** 32


def code_word_hz(word: int, fs: float = FS_HZ) -> float:
    return (int(word) & MASK32) * fs / 2.0 ** 32


class Channel:
    """One channel of a lane at the accumulator level.

    sig: TrackedSignal; carr_hz, chip_hz: the first NCO words (epochs 0 and 1) as rates;
    spacing: early-late spacing Dc (chips); code_len, epoch_periods: the epoch is epoch_periods
    code periods of code_len chips; num_fingers: fingers of the epoch output; chan, gen, band:
    copied into the epoch outputs.
    """

    def __init__(self, sig: TrackedSignal, *, carr_hz, chip_hz, spacing=1.0, code_len=1023,
                 epoch_periods=1, num_fingers=8, chan=0, gen=1, band=0, fs=FS_HZ):
        self.sig = sig
        self.fs = float(fs)
        self.spacing = float(spacing)
        self.code_len = int(code_len)
        self.periods = int(epoch_periods)
        self.nf = int(num_fingers)
        self.chan, self.gen, self.band = int(chan), int(gen), int(band)
        half = self.spacing / 2.0
        self.offsets = [half, 0.0, -half] + [-half - 0.5 * k for k in range(1, self.nf - 2)]
        self.words = {0: (hz_word(chip_hz, fs), hz_word(carr_hz, fs))}
        self.host = {}             # epoch -> words of a host commit applied at its start
        self.periods_at = {}       # epoch -> epoch_periods from that epoch on
        self.run_start = 0         # channel epoch at which the current run began
        self.theta = 0.0           # replica carrier phase (cycles)
        self.code = 0.0            # replica code phase (chips)
        self.n0 = 0
        self.epoch = 0
        self.truth = []            # per epoch: dict of the true errors
        self.loop_off = False      # run_float: apply no update (enable 0)
        self.override_words = None  # run_float: (code, carrier) words applied instead

    # ---- NCO words ---------------------------------------------------------------------------
    def in_force(self, e: int):
        k = e
        while k not in self.words:
            k -= 1
        return self.words[k]

    def apply_update(self, upd) -> None:
        """A loop update (loop_upd_t fields) for its target epoch; one of a stopped run (other
        generation) is dropped as the channel state RAM drops it."""
        if upd is None:
            return
        if "gen" in upd and int(upd["gen"]) != self.gen:
            return
        target = int(upd["target_epoch"]) + self.run_start
        if target in self.host:
            return                 # the host commit for the same boundary wins
        if target - 1 in self.host and target - 1 > self.run_start:
            return                 # computed before the commit at the previous boundary: stale
        if target < self.epoch:
            raise AssertionError(f"update for epoch {target} arrived after it started")
        self.words[target] = (int(upd["code_rate"]) & MASK32, int(upd["carr_rate"]) & MASK32)

    def restart(self, code_word: int, carr_word: int) -> None:
        """A START from the next epoch on: a new run generation, epoch index 0, the given
        words (the replica's phases carry on: the signal is the same)."""
        self.gen = (self.gen + 1) % 16
        self.run_start = self.epoch
        for k in [k for k in self.words if k > self.epoch]:
            del self.words[k]     # updates of the stopped run never match the new run's epochs
        self.words[self.epoch] = (int(code_word) & MASK32, int(carr_word) & MASK32)

    def host_commit(self, e: int, code_word: int, carr_word: int, epoch_periods=None) -> None:
        """A host shadow commit applied at the start of epoch e (flag shadow_host)."""
        self.host[e] = (int(code_word) & MASK32, int(carr_word) & MASK32)
        self.words[e] = self.host[e]
        # A loop update already stored for the boundary after the commit is stale: the lane
        # applies none there (one arriving later is dropped in apply_update).
        self.words.pop(e + 1, None)
        if epoch_periods is not None:
            self.periods_at[e] = int(epoch_periods)

    # ---- one epoch -----------------------------------------------------------------------------
    def next_epoch(self) -> dict:
        e = self.epoch
        if e in self.periods_at:
            self.periods = self.periods_at[e]
        code_w, carr_w = self.in_force(e)
        self.words[e] = (code_w, carr_w)
        r = word_hz(carr_w, self.fs) / self.fs
        q = code_word_hz(code_w, self.fs) / self.fs
        span = self.code_len * self.periods
        nxt = (math.floor(self.code / span + 1e-12) + 1) * span
        n = max(1, math.ceil((nxt - self.code) / q - 1e-9))
        acc = self.sig.correlate(self.n0, n, self.theta, r, self.code, q, self.offsets)
        t_mid = (self.n0 + n / 2.0) / self.fs
        self.truth.append({
            "phase": self.sig.carrier_phase(t_mid) - (self.theta + r * n / 2.0),
            "freq": self.sig.carrier_offset(t_mid) - r * self.fs,
            "tau": self.sig.code_phase(t_mid) - (self.code + q * n / 2.0),
            "t": t_mid, "n": n,
        })
        acc_i = [int(max(-ACC_MAX, min(ACC_MAX, round(v.real)))) for v in acc]
        acc_q = [int(max(-ACC_MAX, min(ACC_MAX, round(v.imag)))) for v in acc]
        theta_end = self.theta + r * n
        code_end = self.code + q * n
        flags = FLAG_SHADOW_HOST if e in self.host and e > self.run_start else 0
        out = {
            "chan": self.chan, "gen": self.gen, "band": self.band,
            "epoch_idx": (e - self.run_start) & MASK32,
            "start_idx": self.n0, "end_idx": self.n0 + n, "flags": flags,
            "code_chip": int(code_end) % self.code_len,
            "code_frac": int((code_end % 1.0) * 2 ** 32) & MASK32,
            "carr_phase": int((theta_end % 1.0) * 2 ** 32) & MASK32,
            "carr_cycles": int(math.floor(theta_end)) & MASK32,
            "code_rate": code_w, "carr_rate": carr_w, "acc_i": acc_i, "acc_q": acc_q,
        }
        self.theta, self.code = theta_end, code_end
        self.n0 += n
        self.epoch += 1
        return out

    # ---- measures ------------------------------------------------------------------------------
    def branch_errors(self, first=0, last=None) -> np.ndarray:
        """Carrier phase error from the nearest Costas lock point (cycles)."""
        p = np.array([t["phase"] for t in self.truth[first:last]])
        return p - np.round(2.0 * p) / 2.0

    def branches(self, first=0, last=None) -> set:
        return {int(round(2.0 * t["phase"])) for t in self.truth[first:last]}

    def freq_errors(self, first=0, last=None) -> np.ndarray:
        return np.array([t["freq"] for t in self.truth[first:last]])

    def code_errors(self, first=0, last=None) -> np.ndarray:
        return np.array([t["tau"] for t in self.truth[first:last]])


def ca_signal(*, cn0, doppler, seed, tau0=0.5, phase0=0.3, rate=0.0, bits=True, inverted=False,
              noise=True) -> TrackedSignal:
    """A GPS L1 C/A signal with random data bits from code phase 0 (bit edges every 20 code
    periods of the received code)."""
    return TrackedSignal(fs_hz=FS_HZ, cn0_dbhz=cn0, doppler_hz=doppler, doppler_rate_hz_s=rate,
                         carr_phase=phase0, code_phase=tau0,
                         bits=random_bits(4000, seed + 1000) if bits else None,
                         inverted=inverted, seed=seed, noise=noise)


def nominal_chip_hz(doppler_hz: float) -> float:
    return CA_CHIP_HZ * (1.0 + doppler_hz / L1_HZ)


def sym_end(epoch: int, epoch_periods: int = 1) -> bool:
    """The data-bit edge falls at the end of this epoch (code-aligned C/A epochs from code
    phase 0: every 20 code periods)."""
    return ((epoch + 1) * epoch_periods) % 20 == 0


def run_float(ch: Channel, floop, epochs: int, *, bit_sync_from=None, events=None,
              start=True) -> Channel:
    """Run the floating-point loop (acg_indep.loop_float.FloatLoop, started from the channel's
    first words) on the channel; its words are rounded to NCO words. events maps an epoch to a
    function (channel, loop) called before it; ch.loop_off (no update applied, as with enable 0)
    and ch.override_words (the words applied instead) emulate the host's controls."""
    if start:
        code_w, carr_w = ch.in_force(0)
        floop.start(word_hz(carr_w, ch.fs), code_word_hz(code_w, ch.fs))
    for _ in range(epochs):
        e = ch.epoch
        if events and e in events:
            events[e](ch, floop)
        ep = ch.next_epoch()
        n = ch.truth[-1]["n"]
        acc = [complex(i, q) for i, q in zip(ep["acc_i"], ep["acc_q"])]
        sync = bit_sync_from is not None and e >= bit_sync_from
        floop.step(n / ch.fs, acc[1], acc[0], acc[2], word_hz(ep["carr_rate"], ch.fs),
                   code_word_hz(ep["code_rate"], ch.fs), bit_sync=sync,
                   sym_end=sym_end(e, ch.periods))
        carr, chip = floop.words(e + 2)
        if ch.override_words is not None:
            code_w, carr_w = ch.override_words
        else:
            code_w, carr_w = hz_word(chip, ch.fs), hz_word(carr, ch.fs)
        if not ch.loop_off:
            ch.apply_update({"target_epoch": e + 2, "code_rate": code_w, "carr_rate": carr_w})
    return ch


# ---- Lock results (a stand-in for the lock unit) ---------------------------------------------
LOCK_OPT, LOCK_PESS, LOCK_BIT_SYNC, LOCK_FALSE = 1, 2, 16, 32


class LockSource:
    """lock_info_t of each epoch: the phase lock detectors of the thesis with the lock unit
    page's counting convention (k2 |I| - |Q| low-passed with k1; good when positive;
    pessimistic lock on the lp-th consecutive good epoch and lost on the first one without,
    optimistic lock on the first good epoch and lost on the lo-th consecutive one without),
    bit_sync from epoch bit_sync_from on with sym_end at the true bit edges, the false-lock flag
    and correction at the epochs of corrections ({epoch: carr_corr}); `force` overrides the
    status byte at given epochs ({epoch: status})."""

    def __init__(self, *, k1=0.0247, k2=0.666, lp=50, lo=240, bit_sync_from=None,
                 corrections=None, force=None, epoch_periods=1):
        self.k1, self.k2, self.lo, self.lp = k1, k2, lo, lp
        self.bit_sync_from = bit_sync_from
        self.corrections = dict(corrections or {})
        self.force = dict(force or {})
        self.periods = epoch_periods
        self.f = 0.0
        self.opt = False
        self.pc = self.oc = 0
        self.log = []

    def lock(self, e: int, prompt: complex) -> dict:
        self.f += self.k1 * (self.k2 * abs(prompt.real) - abs(prompt.imag) - self.f)
        good = self.f > 0
        self.pc = self.pc + 1 if good else 0
        self.oc = 0 if good else self.oc + 1
        pess = good and self.pc >= self.lp
        self.opt = good or (self.opt and self.oc < self.lo)
        sync = self.bit_sync_from is not None and e >= self.bit_sync_from
        status = (LOCK_OPT if self.opt else 0) | (LOCK_PESS if pess else 0)
        status |= LOCK_BIT_SYNC if sync else 0
        corr = self.corrections.get(e)
        if corr is not None:
            status |= LOCK_FALSE
        status = self.force.get(e, status)
        lk = {"status": status, "cn0": 0, "sym_end": int(sync and sym_end(e, self.periods)),
              "sym_valid": 0, "sym_bit": 0, "sym_soft": 0,
              "fll_corr": int(corr is not None), "carr_corr": int(corr or 0) & MASK32}
        self.log.append(lk)
        return lk


def run_model(ch: Channel, engine, epochs: int, lock: LockSource, *, events=None) -> list:
    """Run the bit-exact model (acg_model.loop.LoopEngine, programmed for ch.chan) on the
    channel with the lock results of `lock`; events maps an epoch to a function called before
    it (host actions). Returns the model's outputs per epoch."""
    outs = []
    for _ in range(epochs):
        e = ch.epoch
        if events and e in events:
            events[e]()
        ep = ch.next_epoch()
        lk = lock.lock(e, complex(ep["acc_i"][1], ep["acc_q"][1]))
        out = engine.process(ep, lk)
        ch.apply_update(out["update"])
        outs.append(out)
    return outs
