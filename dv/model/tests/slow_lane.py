"""A slow, sample-by-sample re-derivation of the code generator and correlator lane formulas of
the specification, written apart from the model (it imports nothing from acg_model) so that
the model's vectorized lane can be checked against it.

It steps what the hardware steps: the code NCO by one rate per sample, the two shift registers
one stage per chip (with their period and short-cycle reloads), a 61-position replica delay
line, the carrier NCO with its wrap counter, the pre-integration window sums with the phase of
the window's centre sample (the exact floor of theta(n0) + (M - 1) rate / 2), and the saturating
accumulators, added once per window.
"""

from __future__ import annotations

import math

M32 = (1 << 32) - 1
ACC_LIM = (1 << 31) - 1


def _half_away(x: float) -> int:
    return int(math.copysign(math.floor(abs(x) + 0.5), x))


COS = [_half_away(63 * math.cos(2 * math.pi * (k + 0.5) / 64)) for k in range(64)]
SIN = [_half_away(63 * math.sin(2 * math.pi * (k + 0.5) / 64)) for k in range(64)]


def _signed32(v: int) -> int:
    v &= M32
    return v - (1 << 32) if v >> 31 else v


class _Registers:
    """The dual shift-register generator stepped chip by chip, stages as lists (index k-1 is
    stage k)."""

    def __init__(self, cfg: dict):
        self.a_len = cfg["lfsr_a_len"]
        self.b_len = cfg["lfsr_b_len"]
        self.a_taps = [k for k in range(1, self.a_len + 1) if (cfg["lfsr_a_taps"] >> (k - 1)) & 1]
        self.b_taps = [k for k in range(1, self.b_len + 1) if (cfg["lfsr_b_taps"] >> (k - 1)) & 1]
        self.a_init = [(cfg["lfsr_a_init"] >> (k - 1)) & 1 for k in range(1, self.a_len + 1)]
        self.b_init = [(cfg["lfsr_b_init"] >> (k - 1)) & 1 for k in range(1, self.b_len + 1)]
        self.short = cfg["lfsr_a_short"]
        self.reload()

    def reload(self):
        self.a = list(self.a_init)
        self.b = list(self.b_init)
        self.a_count = 0

    def chip(self) -> int:
        return self.a[-1] ^ self.b[-1]

    def step(self):
        fa = 0
        for k in self.a_taps:
            fa ^= self.a[k - 1]
        fb = 0
        for k in self.b_taps:
            fb ^= self.b[k - 1]
        self.a = [fa] + self.a[:-1]
        self.b = [fb] + self.b[:-1]
        self.a_count += 1
        if self.short and self.a_count == self.short:
            self.a = list(self.a_init)
            self.a_count = 0


class SlowLane:
    """run() returns the epoch outputs of one channel, like the model's run_channel()."""

    def __init__(self, lane_samples: int, num_fingers: int, preint_samples: int = 16):
        self.lane_samples = lane_samples
        self.num_fingers = num_fingers
        self.preint_samples = preint_samples

    def run(self, samples_i, samples_q, cfg, start, shadows, profiles, mcode=None,
            n_epochs=1, loop_updates=(), late_epochs=(), overrun_idx=None):
        code_len = cfg["code_len"]
        n_periods = cfg["epoch_periods"]
        memory = cfg["code_src"] == 1
        regs = None if memory else _Registers(cfg)
        chip = start["code_chip"]
        frac = start["code_frac"]
        if regs is not None:
            for _ in range(chip):
                regs.step()
        period = start["period_idx"]
        sec_idx = start["sec_idx"]
        sec_len = cfg["sec_len"]
        theta = start["carr_phase"]
        cycles = 0

        shadow = dict(shadows[0][1])
        commits = {}
        for e, sh in shadows[1:]:
            commits.setdefault(e, {}).update(sh)
        loops = {e: u for e, u in loop_updates}
        late = set(late_epochs)
        flags = 0 if (chip == 0 and frac == 0 and period == 0) else 0x40
        if 0 in commits:
            shadow.update(commits[0])
            flags |= 0x08
        code_rate = shadow["code_rate"]
        carr_rate = _signed32(shadow["carr_rate"])
        profile = shadow["profile"]
        spacing = shadow["tap_spacing"] + 1

        delay = [0] * 61        # delay[m] = replica bit m samples ago (0 = current)
        nf = self.num_fingers
        acc_i = [0] * nf
        acc_q = [0] * nf
        win_i = [0] * nf
        win_q = [0] * nf
        win_theta = 0           # carrier phase of the window's first sample
        win_count = 0           # samples in the window so far
        k_in_epoch = 0
        epoch = 0
        epoch_start = start["start_idx"]
        n = start["start_idx"]
        outs = []

        def close_window():
            # Centre sample n0 + (M - 1) / 2: the phase floor(theta(n0) + (M - 1) rate / 2).
            nonlocal flags, win_i, win_q, win_count
            centre = (win_theta + ((win_count - 1) * carr_rate) // 2) & M32
            c, s = COS[centre >> 26], SIN[centre >> 26]
            for f in range(nf):
                for acc, m in ((acc_i, win_i[f] * c + win_q[f] * s),
                               (acc_q, win_q[f] * c - win_i[f] * s)):
                    v = acc[f] + m
                    if v > ACC_LIM or v < -ACC_LIM:
                        v = max(-ACC_LIM, min(ACC_LIM, v))
                        flags |= 0x20
                    acc[f] = v
            win_i = [0] * nf
            win_q = [0] * nf
            win_count = 0

        def emit(end):
            outs.append({
                "chan": 0, "epoch_idx": epoch, "start_idx": epoch_start, "end_idx": end,
                "flags": flags, "code_chip": chip, "code_frac": frac,
                "carr_phase": theta, "carr_cycles": cycles & M32,
                "code_rate": code_rate, "carr_rate": carr_rate & M32,
                "acc_i": list(acc_i), "acc_q": list(acc_q)})

        while len(outs) < n_epochs:
            if overrun_idx is not None and n == overrun_idx:
                if win_count:
                    close_window()
                flags |= 0x10
                emit(n)
                break
            if n >= len(samples_i):
                break
            # ---- sample n ----
            if win_count == 0:
                win_theta = theta
            code_bit = int(mcode[cfg["mcode_slot"]][chip]) if memory else regs.chip()
            boc = (frac >> 31) if cfg["boc_en"] else 0
            sec = ((cfg["sec_code"] >> sec_idx) & 1) if sec_len >= 2 else 0
            delay = [code_bit ^ boc ^ sec] + delay[:-1]
            weights = profiles[profile]
            for f in range(nf):
                val = 0
                for j in range(16):
                    if weights[f][j]:
                        val += weights[f][j] * (1 - 2 * delay[j * spacing])
                win_i[f] += val * samples_i[n]
                win_q[f] += val * samples_q[n]
            win_count += 1
            k_in_epoch += 1
            # ---- NCOs to sample n+1 ----
            total = frac + code_rate
            frac = total & M32
            advance = total >> 32
            boundary = False
            for _ in range(advance):
                chip += 1
                if chip == code_len:
                    chip = 0
                    if regs is not None:
                        regs.reload()
                    if sec_len >= 2:
                        sec_idx = (sec_idx + 1) % sec_len
                    period += 1
                    if period == n_periods:
                        period = 0
                        boundary = True
                elif regs is not None:
                    regs.step()
            t = theta + carr_rate
            if t > M32:
                cycles += 1
            elif t < 0:
                cycles -= 1
            theta = t & M32
            n += 1
            # ---- window and epoch ends ----
            if win_count == self.preint_samples or boundary:
                close_window()
            if boundary:
                emit(n)
                epoch += 1
                epoch_start = n
                k_in_epoch = 0
                acc_i = [0] * nf
                acc_q = [0] * nf
                flags = 0
                if epoch in commits:
                    sh = commits[epoch]
                    code_rate = sh.get("code_rate", code_rate)
                    carr_rate = _signed32(sh.get("carr_rate", carr_rate))
                    profile = sh.get("profile", profile)
                    spacing = sh.get("tap_spacing", spacing - 1) + 1
                    flags |= 0x08
                elif (epoch - 1) in commits:
                    # The boundary after the one where a host commit applied (a commit at the
                    # start counts as at B_0) takes no loop update and is not late: that update
                    # was computed on the old words (architecture page, "Host shadow commits").
                    pass
                elif epoch in loops and epoch not in late:
                    code_rate = loops[epoch]["code_rate"]
                    carr_rate = _signed32(loops[epoch]["carr_rate"])
                    flags |= 0x04
                elif cfg.get("loop_closed", 0) and epoch >= 2:
                    # A loop-closed channel whose update did not arrive in time.
                    flags |= 0x80
        return outs
