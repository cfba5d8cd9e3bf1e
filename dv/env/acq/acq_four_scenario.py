"""Composite signals of the four signals on the handset's two bands, the acquisition jobs that
search them, and the peak position each job must find, computed from the signal parameters by
the unit page's hypothesis formula (doc/units/acq.rst, "Hypothesis index" and "Job
arithmetic"), not by the reference model.

Bands (the band buffer's 5-bit components, -15 .. 15):
  band 0, L1/E1 at 4.092 Msps: GPS L1 C/A (1,023 chips at 1.023 Mchip/s, 50 bit/s data) and
  Galileo E1-B (4,092-chip memory code, BOC(1,1), one data symbol per 4 ms code period);
  band 1, L5/E5a at 20.46 Msps: GPS L5 I5 (10,230 chips at 10.23 Mchip/s, the register-A short
  cycle, NH10 secondary code, 100 symbols/s) and Galileo E5a-I (10,230 chips, CS20 secondary
  code, 50 symbols/s).
Each satellite has its own code phase, Doppler (the code Doppler follows the carrier), carrier
phase and C/N0; complex Gaussian noise of SIGMA LSB per component; C/N0 = amp^2 fs / (2
sigma^2). The signal chips come from the codes' direct constructions (phase selectors, code
advances, base registers, the typed E1-B figures); the descriptors carry the dual-LFSR
generator settings or the memory code, so the unit's code generation is checked against an
independent construction.

Prediction (a satellite of chip rate r chips per band sample, code phase phi(n) = phi0 + r n):
hypothesis h of a job says the code phase at the start sample n0 is rho + A (h - T + 1)
code_rate, so the signal sits at h = T - 1 + ((phi(n0) - rho) mod L) / (A code_rate), modulo
the code period in correlator samples; its bin is the one whose frequency dopp_centre +
(b - B/2) dopp_step is nearest to the carrier's Doppler. The tests take peak 0 within one
hypothesis and one bin of that: a data-symbol transition inside a coherent interval (E1-B
changes symbol every code period) splits the Doppler response, and at 200 us coherent the
1 kHz bins of band 1 differ by a few percent, so the adjacent bin can legitimately win; without
data bits the band-0 jobs (1 ms coherent, 500 Hz bins) land on the nearest bin exactly (the
model-side check)."""

from __future__ import annotations

import dataclasses
import math

import numpy as np

from acg_model import codes as mcodes
from acg_model import signals as msig
from acg_model.acq_desc import CodeDesc, Descriptor

from env.acq import acq_e1b_codes as e1b

FS_HZ = {0: 4.092e6, 1: 20.46e6}
SIGMA = 4.0
COMP_MAX = 15
T = 128          # handset gc_taps
S = 16           # handset gc_sections
B = 8            # handset doppler_bins
SLACK = 0.01     # hypotheses, see check_peak

# System: (band, chip rate, carrier, code length, BOC)
SYSTEMS = {
    "ca": (0, 1.023e6, msig.GPS_L1_HZ, 1023, False),
    "e1b": (0, 1.023e6, msig.GAL_E1_HZ, e1b.E1B_CODE_LEN, True),
    "l5i": (1, 10.23e6, msig.GPS_L5_HZ, mcodes.L5_CODE_LEN, False),
    "e5ai": (1, 10.23e6, msig.GAL_E5A_HZ, mcodes.E5A_CODE_LEN, False),
}


def signal_chips(system: str, prn: int) -> np.ndarray:
    """The code as its interface specification constructs it."""
    return {"ca": mcodes.gps_ca_chips, "e1b": e1b.e1b_chips, "l5i": mcodes.gps_l5_i5_chips,
            "e5ai": mcodes.gal_e5a_i_chips}[system](prn)


@dataclasses.dataclass
class Sat:
    system: str
    prn: int
    cn0_dbhz: float
    code_phase: float          # chips at band sample 0 (the integer part sets the period)
    doppler_hz: float
    carrier_phase: float = 0.0

    @property
    def band(self) -> int:
        return SYSTEMS[self.system][0]

    @property
    def code_len(self) -> int:
        return SYSTEMS[self.system][3]

    @property
    def boc(self) -> bool:
        return SYSTEMS[self.system][4]

    def chip_rate_hz(self) -> float:
        _, rate, carrier, _, _ = SYSTEMS[self.system]
        return rate * (1.0 + self.doppler_hz / carrier)

    def chips_per_sample(self) -> float:
        return self.chip_rate_hz() / FS_HZ[self.band]

    def phase_at(self, n: int) -> float:
        """Code phase in chips (modulo the code length) at band sample n."""
        return (self.code_phase + self.chips_per_sample() * n) % self.code_len

    def amplitude(self) -> float:
        return math.sqrt(10 ** (self.cn0_dbhz / 10) * 2 * SIGMA ** 2 / FS_HZ[self.band])

    def satellite(self, rng, data: bool = True) -> msig.Satellite:
        _, rate, carrier, _, boc = SYSTEMS[self.system]
        sec, bit_codes = {"ca": (None, 20), "e1b": (None, 1), "l5i": (mcodes.nh10(), 10),
                          "e5ai": (mcodes.e5a_i_secondary(), 20)}[self.system]
        bits = rng.integers(0, 2, 64, dtype=np.uint8)
        return msig.Satellite(chips=signal_chips(self.system, self.prn), chip_rate_hz=rate,
                              code_phase_chips=self.code_phase, doppler_hz=self.doppler_hz,
                              amplitude=self.amplitude(), data_bits=bits if data else None,
                              bit_period_codes=bit_codes, boc=boc, sec_code=sec,
                              carrier_phase_cycles=self.carrier_phase, carrier_hz=carrier)


def band_samples(sats: list[Sat], band: int, n_samples: int, seed: int,
                 data: bool = True) -> np.ndarray:
    """Complex int64 band samples: the band's satellites plus noise, rounded and clipped to the
    band buffer's components (data False: no data bits, for the model's sharper bin check)."""
    rng = np.random.default_rng(seed)
    x = np.zeros(n_samples, dtype=np.complex128)
    for sat in sats:
        if sat.band == band:
            x += msig.satellite_signal(sat.satellite(rng, data), FS_HZ[band], n_samples)
    x += SIGMA * (rng.standard_normal(n_samples) + 1j * rng.standard_normal(n_samples))
    i = np.clip(np.rint(x.real), -COMP_MAX, COMP_MAX).astype(np.int64)
    q = np.clip(np.rint(x.imag), -COMP_MAX, COMP_MAX).astype(np.int64)
    return i + 1j * q


def word(cycles_per_sample: float) -> int:
    """A signed rate word (x 2^32) as its 32-bit pattern."""
    return int(round(cycles_per_sample * 2 ** 32)) & 0xFFFF_FFFF


def signed32(value: int) -> int:
    value &= 0xFFFF_FFFF
    return value - (1 << 32) if value & 0x8000_0000 else value


def code_desc(system: str, prn: int, mcode_addr: int | None = None) -> CodeDesc:
    """The descriptor's code description: generator settings, or the memory code at
    mcode_addr (E1-B, BOC)."""
    if system == "ca":
        return CodeDesc.lfsr(mcodes.gps_ca_gen_cfg(prn))
    if system == "l5i":
        return CodeDesc.lfsr(mcodes.gps_l5_i5_gen_cfg(prn))
    if system == "e5ai":
        return CodeDesc.lfsr(mcodes.gal_e5a_i_gen_cfg(prn))
    if system == "e1b":
        return CodeDesc.memory(mcode_addr, e1b.E1B_CODE_LEN, boc_en=1)
    raise ValueError(system)


@dataclasses.dataclass
class Job:
    """One search: the codes (system, prn) in group order, the satellite whose code phase sets
    the window (target), and the dwell."""
    tag: int
    codes: list                # [(system, prn)]
    target: Sat
    present: list              # [Sat or None] per code group: the satellite of that code
    rate: int
    ncoh: int
    ncnc: int
    bin_hz: float
    n0: int
    window_chips: float        # chips of the window before the target's phase
    true_bin: int              # the bin the target's Doppler is placed at
    prio: int = 0
    desc: Descriptor | None = None

    @property
    def A(self) -> int:
        return 4 >> self.rate

    @property
    def groups(self) -> int:
        return {1: 0, 2: 1, 4: 2}[len(self.codes)]

    def span(self) -> int:
        """Band samples the dwell reads."""
        return self.A * (self.ncoh * self.ncnc * T + T - 1)


def qthr_of(samples: np.ndarray, A: int) -> int:
    """Requantizer threshold near one deviation of a carrier-mixed correlator sample (the
    carrier table's amplitude is 63)."""
    sigma_s = math.sqrt(float(np.mean(np.abs(samples.astype(np.complex128)) ** 2)) / 2)
    return int(round(math.sqrt(A) * sigma_s * 63))


def make_descriptor(job: Job, samples: np.ndarray, mcode_addr: dict, thr: int = 48,
                    map_dump: int = 0) -> Descriptor:
    """The descriptor of a job: replica phase window_chips before the target's phase at n0,
    the code rate of the target's chip rate, eight bins of bin_hz with the target's Doppler
    nearest to bin true_bin."""
    band = job.target.band
    fs = FS_HZ[band]
    sat = job.target
    code_rate = word(sat.chips_per_sample())
    rho = (sat.phase_at(job.n0) - job.window_chips) % sat.code_len
    rho_word = int(math.floor(rho * 2 ** 32))
    step = word(job.bin_hz / fs)
    # The Doppler lies off the bin centre by up to a third of a bin, by job.
    off = ((job.tag * 37) % 11 - 5) / 15
    centre_hz = sat.doppler_hz - (job.true_bin - B // 2 + off) * job.bin_hz
    G = len(job.codes)
    cds = [code_desc(s, p, mcode_addr.get((s, p))) for s, p in job.codes]
    cds += [CodeDesc() for _ in range(4 - G)]
    desc = Descriptor(tag=job.tag, prio=job.prio, band=band, rate=job.rate, groups=job.groups,
                      map_dump=map_dump, ncoh=job.ncoh, ncnc=job.ncnc, phase_count=S * T // G,
                      thr=thr, qthr=qthr_of(samples[job.n0:job.n0 + job.span()], job.A),
                      start_idx=job.n0, dopp_centre=word(centre_hz / fs), dopp_step=step,
                      code_rate=code_rate, rho_chip=rho_word >> 32,
                      rho_frac=rho_word & 0xFFFF_FFFF, codes=cds)
    job.desc = desc
    return desc


@dataclasses.dataclass
class Prediction:
    g: int
    h: float                  # hypothesis (fraction kept)
    period: float             # code period in hypotheses
    b: int
    sat: Sat


def predict(job: Job) -> list[Prediction]:
    """Where each present code's satellite must appear, from its code phase and Doppler and
    the descriptor's fields only."""
    desc = job.desc
    fs = FS_HZ[job.target.band]
    A = job.A
    rate = desc.code_rate / 2 ** 32
    rho = ((desc.rho_chip << 32) | desc.rho_frac) / 2 ** 32
    centre = signed32(desc.dopp_centre) / 2 ** 32 * fs
    step = signed32(desc.dopp_step) / 2 ** 32 * fs
    out = []
    for g, sat in enumerate(job.present):
        if sat is None:
            continue
        L = sat.code_len
        h = T - 1 + ((sat.phase_at(job.n0) - rho) % L) / (A * rate)
        freqs = [centre + (b - B // 2) * step for b in range(B)]
        b = int(np.argmin([abs(f - sat.doppler_hz) for f in freqs]))
        out.append(Prediction(g=g, h=h, period=L / (A * rate), b=b, sat=sat))
    return out


def hyp_distance(h: int, pred: Prediction) -> float:
    """Distance of hypothesis h from the prediction, modulo the code period."""
    d = (h - pred.h) % pred.period
    return min(d, pred.period - d)


def check_peak(peak, preds: list[Prediction], expect_g: int | None = None) -> str | None:
    """None when peak 0 (g, h, b) is the prediction of its code within one hypothesis and one
    bin (and names code expect_g when given); else the reason. The prediction is a real
    hypothesis (the band-sample code phase at n0 need not fall on the grid), so the hypotheses
    within one of it are one or two integers; SLACK absorbs the code Doppler and rounding of
    the rate words (below 1e-3 hypotheses in these windows)."""
    if peak is None:
        return "no peak"
    best = [p for p in preds if p.g == peak.g]
    if expect_g is not None and peak.g != expect_g:
        return f"peak 0 names code {peak.g}, the strongest present code is {expect_g}"
    if not best:
        return f"peak 0 names code {peak.g}, which is absent from the signal"
    pred = best[0]
    dh = hyp_distance(peak.h, pred)
    if dh > 1.0 + SLACK or abs(peak.b - pred.b) > 1:
        return (f"peak 0 (g {peak.g}, h {peak.h}, b {peak.b}); predicted h {pred.h:.2f} "
                f"b {pred.b} (distance {dh:.2f} hypotheses, {peak.b - pred.b} bins)")
    return None


# ---- The scenario ---------------------------------------------------------------------------
MCODE_ADDR = {("e1b", 1): 0x3C_A504_0000, ("e1b", 2): 0x3C_A504_1000}
BAND_LEN = {0: 24576, 1: 24704}


def satellites() -> list[Sat]:
    """The sky: four C/A, two E1-B, two L5 I5 and two E5a-I satellites at 45 .. 50 dB-Hz."""
    return [
        Sat("ca", 3, 49.0, 317.3 + 1023 * 7, 1830.0, 0.12),
        Sat("ca", 11, 47.0, 802.6 + 1023 * 3, -2460.0, 0.57),
        Sat("ca", 19, 50.0, 140.8 + 1023 * 11, 640.0, 0.81),
        Sat("ca", 24, 46.0, 511.1 + 1023 * 16, -3710.0, 0.33),
        Sat("e1b", 1, 50.0, 2917.4, -1240.0, 0.44),
        Sat("e1b", 2, 49.0, 655.7 + 4092, 2950.0, 0.05),
        Sat("l5i", 1, 50.0, 6120.2 + 10230 * 3, 1460.0, 0.71),
        Sat("l5i", 7, 49.0, 9411.7 + 10230 * 5, -2870.0, 0.26),
        Sat("e5ai", 2, 50.0, 2208.9 + 10230 * 2, -560.0, 0.93),
        Sat("e5ai", 5, 49.0, 4870.4 + 10230 * 9, 3340.0, 0.38),
    ]


def four_signal_jobs(sky: list[Sat]) -> list[Job]:
    """The jobs of the four-signal test: every satellite searched alone (C/A at 2x over the
    whole code, E1-B at 4x over a 512-chip window, L5 and E5a at 4x over 1,024-chip windows,
    a fraction of their period), then C/A code groups: four codes (two absent) and two codes
    (one absent)."""
    sat = {(s.system, s.prn): s for s in sky}
    jobs = []
    tag = 0x20

    def add(codes, target, rate, ncoh, ncnc, bin_hz, n0, window, true_bin):
        nonlocal tag
        present = [sat.get(c) for c in codes]
        jobs.append(Job(tag=tag, codes=codes, target=sat[target], present=present, rate=rate,
                        ncoh=ncoh, ncnc=ncnc, bin_hz=bin_hz, n0=n0, window_chips=window,
                        true_bin=true_bin))
        tag += 1

    # Band 0: C/A at 2x (A = 2, 2 samples per chip), 1 ms coherent (16 blocks), 2 intervals,
    # 500 Hz bins; the window of 2,048 hypotheses covers the whole code.
    add([("ca", 3)], ("ca", 3), 1, 16, 2, 500.0, 0, 600.25, 4)
    add([("ca", 11)], ("ca", 11), 1, 16, 2, 500.0, 3000, 211.5, 2)
    # E1-B at 4x (A = 1, 4 samples per chip, 2 per BOC half chip), 1 ms coherent (32 blocks),
    # 2 intervals; 512 chips of the 4,092 searched.
    add([("e1b", 1)], ("e1b", 1), 2, 32, 2, 500.0, 5000, 301.0, 5)
    add([("e1b", 2)], ("e1b", 2), 2, 32, 2, 500.0, 12000, 77.75, 3)
    # Several codes: four C/A codes (C = 4 sections, H = 512 hypotheses = 256 chips each), two
    # of them not in the signal; then two codes (H = 1,024 = 512 chips), the first absent.
    add([("ca", 5), ("ca", 19), ("ca", 30), ("ca", 24)], ("ca", 19), 1, 16, 2, 500.0, 8000,
        90.5, 6)
    add([("ca", 8), ("ca", 24)], ("ca", 24), 1, 16, 2, 500.0, 15000, 400.0, 1)
    # Band 1: L5 I5 and E5a-I at 4x (A = 1, 2 samples per chip), 200 us coherent (32 blocks),
    # 3 intervals, 1 kHz bins; 1,024 of the 10,230 chips searched.
    add([("l5i", 1)], ("l5i", 1), 2, 32, 3, 1000.0, 0, 500.5, 4)
    add([("l5i", 7)], ("l5i", 7), 2, 32, 3, 1000.0, 4096, 130.25, 6)
    add([("e5ai", 2)], ("e5ai", 2), 2, 32, 3, 1000.0, 8192, 870.0, 3)
    add([("e5ai", 5)], ("e5ai", 5), 2, 32, 3, 1000.0, 12288, 45.75, 1)
    return jobs


def priority_jobs(sky: list[Sat]) -> list[Job]:
    """The jobs of the priority test, in ring order: a long first job (E1-B, 128 blocks of 128
    correlator samples, priority 7) and a second one (C/A, priority 3), then seven jobs over
    the four signals with priorities 2, 6, 0, 6, 4, 7, 1 (two pairs equal)."""
    sat = {(s.system, s.prn): s for s in sky}
    jobs = []
    plan = [
        ([("e1b", 1)], ("e1b", 1), 2, 32, 4, 500.0, 5000, 301.0, 5, 7),
        ([("ca", 3)], ("ca", 3), 1, 16, 2, 500.0, 1000, 433.5, 3, 3),
        ([("l5i", 1)], ("l5i", 1), 2, 32, 2, 1000.0, 2000, 720.0, 5, 2),
        ([("ca", 11)], ("ca", 11), 1, 16, 2, 500.0, 9000, 95.25, 4, 6),
        ([("e5ai", 2)], ("e5ai", 2), 2, 32, 2, 1000.0, 6000, 333.0, 2, 0),
        ([("ca", 2), ("ca", 19), ("ca", 13), ("ca", 28)], ("ca", 19), 1, 16, 2, 500.0, 4000,
         150.0, 4, 6),
        ([("e1b", 2)], ("e1b", 2), 2, 32, 2, 500.0, 14000, 402.5, 6, 4),
        ([("e5ai", 5)], ("e5ai", 5), 2, 32, 2, 1000.0, 10000, 610.75, 3, 7),
        ([("l5i", 7)], ("l5i", 7), 2, 32, 2, 1000.0, 16000, 58.0, 4, 1),
    ]
    for k, (codes, target, rate, ncoh, ncnc, bin_hz, n0, window, true_bin, prio) in \
            enumerate(plan):
        jobs.append(Job(tag=0x40 + k, codes=codes, target=sat[target],
                        present=[sat.get(c) for c in codes], rate=rate, ncoh=ncoh, ncnc=ncnc,
                        bin_hz=bin_hz, n0=n0, window_chips=window, true_bin=true_bin,
                        prio=prio))
    return jobs


def priority_order(prios: list[int], fetched: int, queue_depth: int = 4) -> list[int]:
    """Ring indices in dispatch order by the job-queue rule (highest priority among the
    fetched descriptors, the oldest among equal ones; a dispatched entry refilled from the
    ring before the next dispatch): the first `fetched` descriptors are dispatched alone in
    ring order (published before the rest), the others fill the queue meanwhile."""
    order = list(range(fetched))
    later = list(range(fetched, len(prios)))
    queue = later[:queue_depth]
    later = later[queue_depth:]
    while queue:
        best = max(queue, key=lambda i: (prios[i], -queue.index(i)))
        queue.remove(best)
        order.append(best)
        if later:
            queue.append(later.pop(0))
    return order


def target_index(job: Job) -> int:
    """Code index of the job's target: the satellite the window is placed on (the strongest
    of the job's codes in the signal)."""
    return [g for g, s in enumerate(job.present) if s is job.target][0]


def mcode_images() -> dict:
    """Memory-code address -> bytes."""
    return {addr: e1b.memory_bytes(e1b.e1b_chips(prn)) for (_, prn), addr in MCODE_ADDR.items()}


async def load_scenario(test, seed: int):
    """In a unit test (AcqTestBase): the sky, both bands' samples written to the players and
    played into the buffers, the E1-B codes in system memory. Returns (sky, bands)."""
    assert test.cfg_name == "handset", "the bands and dwells are the handset's"
    assert test.cfg["num_bands"] == 2, "band 1 (L5/E5a) is needed"
    sky = satellites()
    bands = {b: band_samples(sky, b, BAND_LEN[b], seed=seed + b) for b in (0, 1)}
    for addr, image in mcode_images().items():
        test.mem.write(addr, image)
    for b, x in bands.items():
        await test.load_band(b, x.real.astype(np.int64), x.imag.astype(np.int64))
    return sky, bands
