"""Base of the acg_top acquisition tests: GPS L1 C/A satellites with short (truncated) codes on
RF port 0, searched by the acquisition unit through the descriptor ring in system memory,
confirmed and handed over to tracking channels from the handover pool with a template; the
job-done records on the correlation-map ring and the epoch records of the handed-over channels
(with their run generation) compared bit for bit with the reference model.

Scenario: the clocks and the band stream of the tracking tests (TopTrackTestBase: 4.092 Msps
band rate, core and bus clocks eight times slower than nominal) with 127-chip codes (epochs of
one code period, 508 band samples, about 124 us); the dwell
is 2x rate (two correlator samples per chip) with four codes at once (G = 4, C = 4 sections
each, H = 512 hypotheses, of which the first 254 are one code period and enter the peak
list): the satellite's code in group 0 and three codes of satellites that are not in the sky,
so that peak 0 is the satellite's; ncoh = 8 blocks (two code periods, 0.5 ms coherent, so
that neighbouring 500 Hz bins differ), ncnc = 1 (the confirmation needs a period start
between H and N T correlator samples), eight 500 Hz bins around 0 Hz, detection at three
times the floor. Jobs start at an absolute band sample whose dwells are already in the buffer
when the job is published.

Expected values: acg_model.acq.run_job on the model's band samples (FrontEnd of the played
block from the stream start), with the templates as written and the channels' pool and states
as the host has set them; the handed-over channel's epoch records from the model chain of
TopTrackTestBase.model_track started on the model's handover values."""

from __future__ import annotations

import math

import numpy as np
import pyuvm
from cocotb.triggers import Timer

import acg_model
from acg_model import acq as macq
from acg_model import acq_records as mrec

from env.regs import regmap as rm
from env.top.epoch_ring_host import EpochRingHost
from env.top.map_ring_host import MapRingHost
from env.top.run_record_scoreboard import RunRecordScoreboard
from env.top.top_acq_host import TopAcqHost
from env.top.top_host import TopHost
from env.top.top_test_base import TopTestBase, fe_model_args
from env.top.top_track_base import PRNS, TopTrackTestBase
from env.top.track import Track

DESC_BASE = 0x00_0060_0000
DESC_LOG2 = 4
MAP_BASE = 0x00_0080_0000
MAP_SIZE_CODE = 4
ACQ_RATE = 1
ACQ_A = 2
NCOH = 8
NCNC = 1
GROUPS = 2                # four codes
ABSENT_PRNS = (30, 31, 32)  # codes searched with the satellite's, not in the sky
BIN_HZ = 500.0
THR = 48                  # 3.0 times the floor
T_TAPS = 128
BIT_CODES = 160           # 50 bit/s data: 20 ms of 127-chip periods
CHAN_STARTING = 1


class TopAcqTestBase(TopTrackTestBase):
    """Subclasses write run_body(); CLOSED selects the template's loop_closed."""

    CLOSED = True
    CODE_LEN = 127
    EPOCHS = 4
    SATS = 4
    POOL = (0, 1, 2, 3)
    BLOCK_SAMPLES = 14_000
    JOB_N0 = 128
    SEED = 71
    WATCHDOG_CYCLES = 20_000_000

    def build_phase(self):
        TopTestBase.build_phase(self)
        self.cfg_name = self.tb_cfg.name
        cdb = pyuvm.ConfigDB()
        cdb.set(None, "*", "dma_cfg", self.cfg)
        self.ring_host = EpochRingHost("ring_host", self)
        self.map_host = MapRingHost("map_host", self)
        self.run_sb = RunRecordScoreboard("run_sb", self)

    def connect_phase(self):
        TopTestBase.connect_phase(self)
        for host in (self.ring_host, self.map_host):
            host.regs = self.env.regs
            host.mem = self.env.mem
        self.ring_host.ap.connect(self.run_sb.fifo.analysis_export)
        self.host = TopHost(self.env.regs)
        self.acq_host = TopAcqHost(self.env.regs, self.env.mem)
        self.acq_cfg = macq.acq_cfg(self.cfg_name)
        self.templates = [macq.HoTemplate() for _ in range(4)]
        self.chan_states: dict[int, int] = {}
        self.pool = set()
        self.job_results: list = []
        self.latencies: list[int] = []

    # ---- Scenario ------------------------------------------------------------------------
    @property
    def epoch_cycles(self) -> int:
        """Core cycles of one epoch of this test (the band rate is the port rate, D = 1)."""
        return self.epoch_samples * self.tb_cfg.rf_ps[0] // self.tb_cfg.core_ps

    def sky(self, rng) -> list:
        """The satellites: PRNS[k] with CODE_LEN-chip codes, Doppler within the outer bin
        centres."""
        sats = []
        for k in range(self.SATS):
            chips = acg_model.gps_ca_chips(PRNS[k])[:self.CODE_LEN]
            sats.append(acg_model.Satellite(
                chips=chips, code_phase_chips=float(rng.uniform(0, 20 * self.CODE_LEN)),
                doppler_hz=float(rng.uniform(-1900, 1400)), amplitude=self.AMPLITUDE,
                data_bits=rng.integers(0, 2, 64, dtype=np.uint8), bit_period_codes=BIT_CODES,
                carrier_phase_cycles=float(rng.uniform(0, 1))))
        return sats

    def descriptor(self, prn: int, tag: int, n0: int, handover: bool = True, templ: int = 0,
                   **fields):
        codes = [self.code_desc(p, templ) for p in (prn, *ABSENT_PRNS)]
        rho = (T_TAPS - 1) * ACQ_A * self.code_rate_word()   # hypothesis h: h / 2 chips at n0
        desc = dict(tag=tag, rate=ACQ_RATE, groups=GROUPS, ncoh=NCOH, ncnc=NCNC,
                    phase_count=ACQ_A * self.CODE_LEN, thr=THR, qthr=self.qthr,
                    start_idx=n0, dopp_centre=0, dopp_step=self.hz_word(BIN_HZ),
                    code_rate=self.code_rate_word(), rho_chip=rho >> 32,
                    rho_frac=rho & 0xFFFF_FFFF, handover=int(handover), codes=codes)
        desc.update(fields)
        return macq.Descriptor(**desc)

    def code_desc(self, prn: int, templ: int = 0):
        """The C/A code of prn cut to CODE_LEN chips, as an LFSR code description."""
        gen = dict(acg_model.gps_ca_gen_cfg(prn))
        gen["code_len"] = self.CODE_LEN
        return macq.CodeDesc.lfsr(gen, templ=templ)

    def code_rate_word(self) -> int:
        return int(round(1.023e6 / self.BAND_HZ * 2 ** 32))

    def hz_word(self, hz: float) -> int:
        return int(round(hz / self.BAND_HZ * 2 ** 32))

    def dwell_samples(self) -> int:
        """Band samples of a detection and a confirmation dwell."""
        return ACQ_A * (2 * NCOH * NCNC * T_TAPS + T_TAPS - 1)

    # ---- Set-up --------------------------------------------------------------------------
    async def set_up_acq(self, template: macq.HoTemplate, irq: bool = True) -> None:
        """Profile, loop coefficients and parameters of every pool channel, the epoch ring, the
        map ring, the descriptor ring, template 0, the pool."""
        self.engine = acg_model.loop.LoopEngine(self.cfg_name)
        await self.check_identification()
        pool_tracks = [Track(c, None, 0.0, 0.0) for c in sorted(set(self.POOL))]
        await self.set_up_host(pool_tracks, self.engine)
        await self.acq_host.enable_map_ring(MAP_BASE, MAP_SIZE_CODE)
        self.map_host.attach(MAP_BASE, MAP_SIZE_CODE)
        await self.acq_host.enable_queue(DESC_BASE, DESC_LOG2)
        self.templates[0] = template
        await self.acq_host.write_template(0, template)
        await self.set_pool(self.POOL)
        if irq:
            await self.env.regs.write(rm.IRQ_ENABLE, rm.IRQ_RING_EPOCH | rm.IRQ_ERROR_MASK
                                      | rm.IRQ_JOB_DONE)

    async def set_pool(self, channels) -> None:
        self.pool = set(channels)
        await self.acq_host.set_pool(self.pool, self.cfg["num_channels"])

    async def start_stream(self) -> None:
        """Band 0 from port 0 playing the composite; the model's band samples."""
        rng = np.random.default_rng(self.SEED)
        self.sats = self.sky(rng)
        x = acg_model.composite(self.sats, self.BAND_HZ, self.BLOCK_SAMPLES, self.NOISE_SIGMA,
                                self.SEED)
        i_codes, q_codes = acg_model.quantize_signmag(x, self.CODE_BITS, 1.0,
                                                      port_bits=self.cfg["port_sample_bits"])
        fe = fe_model_args(fmt=0, decim=0, shift=8)
        # The test ends while the block still plays: every band word that arrives is checked.
        result, self.play_task = await self.start_and_play(0, 0, fe, i_codes, q_codes,
                                                           wait_done=False, min_words=1)
        self.band_i = np.asarray(result.i)
        self.band_q = np.asarray(result.q)
        self.samples = self.band_i + 1j * self.band_q
        sigma = math.sqrt(float(np.mean(self.band_i.astype(float) ** 2
                                        + self.band_q.astype(float) ** 2)) / 2)
        self.qthr = int(round(math.sqrt(ACQ_A) * sigma * 63))

    async def wait_written(self, index: int, limit_us: float = 20_000) -> None:
        """Until the band's write index has passed sample index."""
        waited = 0.0
        while await self.env.regs.read48(rm.band_reg(0, rm.WR_IDX_LO)) <= index:
            await Timer(20, "us")
            waited += 20
            assert waited < limit_us, f"band 0: sample {index} not written in {limit_us} us"

    async def stage_host_start(self, chan: int, k: int, behind: int = 2048,
                               loop_closed: int = 1) -> Track:
        """Staging registers of a host START of chan: satellite k's code and Doppler, started
        `behind` band samples behind the writer (its samples are in the buffer) on a code
        period start, four band samples per chip exactly."""
        sat = self.sats[k % len(self.sats)]
        gen = dict(acg_model.gps_ca_gen_cfg(PRNS[k % len(self.sats)]))
        gen["code_len"] = self.CODE_LEN
        track = Track(chan, sat, 0.0, 0.0)
        track.cfg = acg_model.make_chan_cfg(gen, band=0, epoch_periods=1,
                                            loop_closed=loop_closed)
        wr = await self.env.regs.read48(rm.band_reg(0, rm.WR_IDX_LO))
        track.start = {"start_idx": (wr - behind) // 64 * 64, "code_chip": 0, "code_frac": 0,
                       "sec_idx": 0, "period_idx": 0, "carr_phase": 0}
        track.shadow = {"code_rate": self.code_rate_word(),
                        "carr_rate": self.hz_word(sat.doppler_hz) & 0xFFFF_FFFF,
                        "profile": 0, "tap_spacing": 0}
        await self.host.write_staging(track.cfg, track.start, track.shadow)
        return track

    # ---- Jobs ----------------------------------------------------------------------------
    def channels(self) -> macq.HandoverChannels:
        return macq.HandoverChannels(pool=set(self.pool), states=dict(self.chan_states))

    def predict(self, desc, channels=None):
        return macq.run_job(self.samples, desc, self.acq_cfg, templates=self.templates,
                            channels=self.channels() if channels is None else channels)

    async def wait_job_records(self, count: int, limit_us: float = 5_000) -> list:
        waited = 0.0
        while len(self.map_host.job_records()) < count:
            await Timer(10, "us")
            waited += 10
            assert waited < limit_us, f"{count} job-done records expected within " \
                f"{limit_us} us, {len(self.map_host.job_records())} arrived"
        return self.map_host.job_records()

    def compare_job(self, got: list, model, note: str = "") -> None:
        """A job-done record against the model's (under the model's mask)."""
        want = model.records[-1]
        mask = model.mask
        if [g & m for g, m in zip(got, mask)] != [w & m for w, m in zip(want, mask)]:
            g = mrec.decode_job_done(got)
            w = mrec.decode_job_done(want)
            diff = [f"{f} {getattr(g, f)} (model {getattr(w, f)})"
                    for f in ("status", "tag", "peaks", "ho_chan", "detected", "confirmed",
                              "handed_over", "n0", "floor", "mac_cycles", "conf_floor",
                              "conf_peak", "ho_start") if getattr(g, f) != getattr(w, f)]
            raise AssertionError(f"job-done record {note}: " + ", ".join(diff or ["masked bits"]))

    def expect_run(self, handover, gen: int, epochs: int | None = None) -> Track:
        """The model's records of a channel started on handover values (its run generation
        gen), registered with the run scoreboard; epochs: how many to model (default: every
        epoch the played samples hold, for a channel left running); returns the track."""
        track = Track(handover.chan, None, 0.0, 0.0)
        track.cfg = dict(handover.cfg)
        track.start = dict(handover.start)
        track.shadow = dict(handover.shadow)
        self.host.gen[handover.chan] = gen
        if epochs is None:
            epochs = len(self.band_i) // self.epoch_samples + 2
        self.model_track(track, self.band_i, self.band_q, self.engine, epochs)
        track.required = self.EPOCHS
        assert len(track.records) >= self.EPOCHS, f"channel {track.chan}: the model closes " \
            f"only {len(track.records)} epochs in the played samples"
        self.run_sb.expect(track.chan, gen, track.records, self.EPOCHS)
        return track

    async def handover_latency(self, chan: int, gen: int, limit_epochs: int = 8) -> int:
        """ACQ_HO_LATENCY once the channel's new run has given its first record: the register
        is written at the run's first slot grant, which comes before that record."""
        from env.acq import acq_regmap as arm
        epoch_ps = self.epoch_samples * self.tb_cfg.rf_ps[0]
        for _ in range(4 * limit_epochs):
            if self.run_sb.count(chan, gen):
                return await self.env.regs.read(arm.HO_LATENCY)
            await Timer(epoch_ps // 4, "ps")
        raise AssertionError(f"channel {chan}: no record of generation {gen} within "
                             f"{limit_epochs} epochs of its handover")

    async def wait_records(self, limit_epochs: int = 30) -> None:
        epoch_ps = self.epoch_samples * self.tb_cfg.rf_ps[0]
        for _ in range(4 * limit_epochs):
            if self.run_sb.complete():
                break
            await Timer(epoch_ps // 4, "ps")
        await self.ring_host.poll_once()
        self.run_sb.final_check()

    def report(self, text: str) -> None:
        self.logger.info(text)
        print(text, flush=True)

