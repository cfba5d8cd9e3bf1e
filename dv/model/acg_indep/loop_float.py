"""Floating-point tracking loop: the independent reference of the tracking-loop engine.

Written from chapter 3 of the tracking-loop thesis (*Analysis and implementation of a
Doppler-effect mitigation algorithm for GPS receivers on an FPGA using the LEON soft
processor*: the Costas arctangent phase discriminator of section 3.4.1, the atan2(cross, dot)
frequency discriminator of section 3.4.2, the FLL-assisted loop filter and its natural
frequencies of section 3.4.3, the normalized early-minus-late envelope discriminator and its gain
4 Bn of section 3.5.1, the carrier aiding of the code NCO of section 3.5.2, the phase lock
detector of section 3.7.1) and textbook loop theory, not from the fixed-point specification of
the engine; it imports nothing from acg_model. Units are physical: cycles, Hz, chips, seconds.

Structure: the loop filter in estimator-predictor form. The loop keeps an estimate of the
received carrier (phase, frequency and frequency rate at the middle of the last measured epoch)
and of the code error, updates it from the discriminators with the gains of the thesis's analog
loop (third order: wn = Bp / 0.7845, gains b3 wn T = 2.4 wn T on the phase, a3 (wn T)^2 =
1.1 (wn T)^2 on the frequency, (wn T)^3 on the rate; second order: wn = Bp / 0.53, 1.414 wn T
and (wn T)^2; the FLL assist: second order wf = Bf / 0.53, 1.414 wf T on the frequency and
(wf T)^2 on the rate, first order 4 Bf T), and sets the NCO words of the epoch two epochs ahead
from the prediction of the estimate to that epoch and the replica phase the epochs in between
will have accumulated. The replica phase is known to the loop (it integrates the NCO rates each
epoch ran with), so the measured errors are turned into errors of the estimate and the loop
update's delay of two epochs (the timing contract: the words computed from epoch e take effect
at the start of epoch e + 2) lies outside the estimator's feedback: the estimator's gains are
those of the analog loop at any Bn T the tracker is stable for, and the delay costs only the
prediction.

Discriminators (section 3.4.1 and 3.4.2): phase atan(Q/I) (Costas, two quadrants) or atan2(Q, I)
(pilot); frequency atan2(cross, dot) over consecutive prompts, taken against the estimate's
prediction of the prompt's turn: four quadrants (+-1/(2T) about the prediction) in the first
half of the pull-in, then two quadrants (+-1/(4T) about the prediction, data-bit insensitive);
code (E - L) / (E + L) of the envelopes (section 3.5.1), turned into chips with the slope of a
triangular correlation peak: for an early-late spacing Dc (early at +Dc/2) and a code error tau
with |tau| <= Dc / 2, E = 1 - Dc/2 + tau and L = 1 - Dc/2 - tau, so
(E - L) / (E + L) = 2 tau / (2 - Dc) and tau = e (2 - Dc) / 2.

Profiles: pull-in (a first-order FLL alone for pullin_s, four quadrants and wide in the first
half, two quadrants and narrow in the second), tracking (the PLL, with a first-order FLL assist
for its first assist_s: the two-quadrant FLL's noise at 1 ms and 35 dB-Hz would double the phase
jitter if it stayed) and, once the data-bit boundary is known (given by the caller, as the lock
unit would) and tracking has run for pullin_s, a long coherent integration over each data bit
with the third-order PLL alone, one update of the estimate per bit. Tracking and the long
integration end (back to pull-in) when the optimistic phase lock of section 3.7.1 (|I| and |Q|
low-passed with k1 = 0.0247, A = k2 F_I with k2 = 0.666 against B = F_Q) sees more than 240
windows with A <= B.

Code: a first-order DLL (Bc, wider during the pull-in) with carrier aiding: the code rate is
the nominal chip rate scaled by the carrier's Doppler (code-to-carrier ratio ``ratio``, negative
for a spectrally inverted front end) plus 4 Bc times the code error predicted to the start of
the epoch the words apply to.
"""

from __future__ import annotations

import dataclasses
import math

WIDE, TRACK, LONG = "pull-in", "tracking", "long"


def wrap(x: float, period: float) -> float:
    """x reduced to -period/2 .. period/2."""
    return x - period * math.floor(x / period + 0.5)


def angle_cycles(z: complex) -> float:
    return math.atan2(z.imag, z.real) / (2.0 * math.pi)


def costas_angle(z: complex) -> float:
    """atan(Q / I) in cycles, -0.25 .. 0.25 (0 for a zero vector)."""
    if z.real == 0.0:
        return 0.0 if z.imag == 0.0 else math.copysign(0.25, z.imag)
    return math.atan(z.imag / z.real) / (2.0 * math.pi)


def envelope_ratio(early: complex, late: complex) -> float:
    e, l_ = abs(early), abs(late)
    return 0.0 if e + l_ == 0.0 else (e - l_) / (e + l_)


def tau_from_ratio(ratio: float, spacing: float) -> float:
    """Code error (chips) of a normalized envelope ratio on a triangular peak."""
    return ratio * (2.0 - spacing) / 2.0


@dataclasses.dataclass
class LoopBands:
    """Noise bandwidths (Hz) of the profiles."""
    fll_wide: float = 5.0         # pull-in FLL, first half (first order, four quadrants)
    fll_narrow: float = 2.0       # pull-in FLL, second half (first order, two quadrants)
    pll: float = 15.0             # tracking PLL
    pll_third: bool = True        # tracking PLL order 3 (else 2)
    fll_assist: float = 1.0       # FLL assist (first order) in the first assist_s of tracking
    assist_s: float = 0.3
    pll_long: float = 8.0         # third-order PLL of the long coherent integration
    dll_wide: float = 4.0         # first-order DLL of the pull-in
    dll: float = 1.0              # first-order DLL of tracking and the long integration


def pll_gains(bn: float, t: float, third: bool) -> tuple[float, float, float]:
    """(phase, frequency, rate) gains of the PLL for bandwidth bn and update period t."""
    if bn <= 0.0:
        return 0.0, 0.0, 0.0
    if third:
        wt = bn / 0.7845 * t
        return 2.4 * wt, 1.1 * wt * wt, wt ** 3
    wt = bn / 0.53 * t
    return 1.414 * wt, wt * wt, 0.0


def fll_gains(bn: float, t: float, second: bool) -> tuple[float, float]:
    """(frequency, rate) gains of the FLL for bandwidth bn and update period t."""
    if bn <= 0.0:
        return 0.0, 0.0
    if second:
        wt = bn / 0.53 * t
        return 1.414 * wt, wt * wt
    return 4.0 * bn * t, 0.0


class FloatLoop:
    """One channel's carrier and code loop.

    chip_hz: nominal chip rate; ratio: code-to-carrier Doppler ratio (chip rate over carrier
    frequency, negative for a spectrally inverted front end); spacing: early-late spacing Dc
    (chips); pilot: four-quadrant PLL (dataless signal); bands: LoopBands; pullin_s: time the
    wide FLL runs before the PLL starts.
    """

    def __init__(self, *, chip_hz, ratio, spacing=1.0, pilot=False, bands=None, pullin_s=0.8):
        self.chip_hz = float(chip_hz)
        self.ratio = float(ratio)
        self.spacing = float(spacing)
        self.pilot = bool(pilot)
        self.bands = bands or LoopBands()
        self.pullin_s = float(pullin_s)
        self.half = 1.0 if self.pilot else 0.5
        self.history = []        # (window middle, profile, carrier estimate, code error) each

    def start(self, carr_hz: float, chip_rate: float) -> None:
        """Start from the acquisition's carrier offset and chip rate (the words of epochs 0 and
        1)."""
        self.cmd = {0: (float(carr_hz), float(chip_rate))}
        self.epoch = 0
        self.t = 0.0             # start of the next epoch (s)
        self.theta = 0.0         # replica carrier phase at self.t (cycles)
        self.code = 0.0          # replica code phase at self.t (chips)
        self.t_len = None        # length of the last epoch
        self.rebase(float(carr_hz))

    def rebase(self, carr_hz: float, profile: str = WIDE) -> None:
        """Restart the filter from a carrier frequency (a loop reset): no phase estimate, no
        frequency rate, in the given profile (pull-in unless told)."""
        self.freq = carr_hz      # received carrier frequency estimate at t_est (Hz)
        self.rate = 0.0          # its rate (Hz/s)
        self.phase = None        # received carrier phase estimate at t_est (cycles)
        self.t_est = self.t
        self.code_rx = None      # received code phase estimate at t_est (chips)
        self.profile = profile
        self.profile_epochs = 0
        self.prev = None         # (epoch, window middle, prompt, replica phase) of the last
        self.window = None       # long coherent sum being formed
        self.lp_i = self.lp_q = 0.0
        self.unlocked = 0

    def words(self, epoch: int) -> tuple[float, float]:
        """(carrier Hz, chip rate) in force for an epoch: the last ones set at or before it."""
        while epoch not in self.cmd:
            epoch -= 1
        return self.cmd[epoch]

    # ---- one epoch -------------------------------------------------------------------------
    def step(self, t_len: float, prompt: complex, early: complex, late: complex,
             carr_used: float, chip_used: float, *, bit_sync=False, sym_end=False) -> None:
        """Epoch self.epoch of t_len seconds ran with carr_used (Hz) and chip_used (chips/s);
        sets the words of epoch self.epoch + 2. bit_sync, sym_end: the data-bit boundary is
        known and falls at this epoch's end."""
        part = (prompt, early, late, t_len, self.theta + carr_used * t_len / 2.0,
                self.code + chip_used * t_len / 2.0)
        self.t_len = t_len
        t_start = self.t
        self.theta += carr_used * t_len
        self.code += chip_used * t_len
        self.t += t_len
        self.profile_epochs += 1
        if self.profile == LONG:
            if self.window is None:
                self.window = [0j, 0j, 0j, 0.0, 0.0, 0.0, t_start]
            w = self.window
            for k in range(3):
                w[k] += part[k]
            w[3] += t_len
            w[4] += t_len * part[4]
            w[5] += t_len * part[5]
            if sym_end:
                self.window = None
                self._measure(w[6] + w[3] / 2.0, w[3], w[0], w[1], w[2], w[4] / w[3],
                              w[5] / w[3], fll=False)
        else:
            self._measure(t_start + t_len / 2.0, t_len, prompt, early, late, part[4], part[5],
                          fll=True)
            if (self.profile == TRACK and bit_sync and sym_end
                    and self.profile_epochs * t_len >= self.pullin_s):
                self._set_profile(LONG)      # the long integration starts with the next bit
        self._command(self.epoch)
        self.epoch += 1

    def _set_profile(self, profile: str) -> None:
        self.profile = profile
        self.profile_epochs = 0
        self.prev = None
        self.window = None

    def _measure(self, t_mid, t_w, prompt, early, late, theta_mid, code_mid, fll):
        b = self.bands
        dt = t_mid - self.t_est
        f_mean = self.freq + self.rate * dt / 2.0
        freq = self.freq + self.rate * dt
        rate = self.rate
        phase = None if self.phase is None else self.phase + f_mean * dt
        wide_part = self.profile == WIDE and self.profile_epochs * t_w < self.pullin_s / 2.0
        # Frequency discriminator over consecutive windows.
        nu_f = None
        if fll and self.prev is not None and self.prev[0] == self.epoch - 1:
            _, t_prev, p_prev, theta_prev = self.prev
            gap = t_mid - t_prev
            z = prompt * p_prev.conjugate()
            four = self.pilot or wide_part
            d = angle_cycles(z) if four else costas_angle(z)
            pred = (self.freq + self.rate * (dt - gap / 2.0)) * gap - (theta_mid - theta_prev)
            nu_f = wrap(d - pred, 1.0 if four else 0.5) / gap
        self.prev = (self.epoch, t_mid, prompt, theta_mid) if fll else None
        # Phase discriminator.
        z_p = angle_cycles(prompt) if self.pilot else costas_angle(prompt)
        if self.profile == WIDE:
            kf = fll_gains(b.fll_wide if wide_part else b.fll_narrow, t_w, False)
            kp = (0.0, 0.0, 0.0)
        elif self.profile == TRACK:
            assist = b.fll_assist if self.profile_epochs * t_w < b.assist_s else 0.0
            kf = fll_gains(assist, t_w, False)
            kp = pll_gains(b.pll, t_w, b.pll_third)
        else:
            kf = (0.0, 0.0)
            kp = pll_gains(b.pll_long, t_w, True)
        if kp[0] > 0.0:
            if phase is None:
                phase = theta_mid + z_p      # phase acquisition when the PLL starts
            nu_p = wrap(theta_mid + z_p - phase, self.half)
            phase += kp[0] * nu_p
            freq += kp[1] * nu_p / t_w
            rate += kp[2] * nu_p / (t_w * t_w)
        if nu_f is not None:
            freq += kf[0] * nu_f
            rate += kf[1] * nu_f / t_w
        self.phase, self.freq, self.rate, self.t_est = phase, freq, rate, t_mid
        # Code: the received code phase from the replica's and the measured error.
        tau = tau_from_ratio(envelope_ratio(early, late), self.spacing)
        self.code_rx = code_mid + tau
        # Optimistic phase lock (section 3.7.1) and the profile changes.
        self.lp_i += 0.0247 * (abs(prompt.real) - self.lp_i)
        self.lp_q += 0.0247 * (abs(prompt.imag) - self.lp_q)
        self.unlocked = 0 if 0.666 * self.lp_i > self.lp_q else self.unlocked + 1
        if self.profile == WIDE and self.profile_epochs * t_w >= self.pullin_s:
            self._set_profile(TRACK)
            self.lp_i, self.lp_q = abs(prompt.real), abs(prompt.imag)
            self.unlocked = 0
        elif self.profile != WIDE and self.unlocked > 240:
            self._set_profile(WIDE)
            self.phase = None
        self.history.append((t_mid, self.profile, freq, tau))

    def _command(self, e: int) -> None:
        """Words of epoch e + 2 from the estimate, predicted to that epoch, and the replica
        phases the epoch will start from."""
        carr1, chip1 = self.words(e + 1)
        t_len = self.t_len
        t2 = self.t + t_len                  # start of epoch e + 2
        theta2 = self.theta + carr1 * t_len
        code2 = self.code + chip1 * t_len
        dt2 = t2 - self.t_est
        f_mid = self.freq + self.rate * (dt2 + t_len / 2.0)
        carr = f_mid
        if self.phase is not None:
            phase2 = self.phase + self.freq * dt2 + 0.5 * self.rate * dt2 * dt2
            carr += wrap(phase2 - theta2, self.half) / t_len
        chip = self.chip_hz + self.ratio * f_mid
        if self.code_rx is not None:
            code_rx2 = (self.code_rx + self.chip_hz * dt2
                        + self.ratio * (self.freq * dt2 + 0.5 * self.rate * dt2 * dt2))
            bc = self.bands.dll_wide if self.profile == WIDE else self.bands.dll
            chip += 4.0 * bc * (code_rx2 - code2)
        self.cmd[e + 2] = (carr, chip)
