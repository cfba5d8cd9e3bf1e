"""acg_top acquisition job submitted and completed by the C driver of sw/ (wearable), and a
tracking channel started from its result.

Through the driver (dv/fw): the band start, the correlation-map ring and the descriptor ring
(acg_ring_enable, acg_acq_enable), the interrupt enable, the start index of the job (the band's
48-bit write index read LO then HI, minus the dwell's samples: every sample written and still
in the buffer), the descriptor written into system memory and published (acg_acq_submit; its
128 bytes equal the model's encoding), completion from the job-done interrupt
(irq_job_done_o, then acg_irq_service: IRQ_STATUS read and cleared, the map ring serviced,
RING_RD written), the record decoded (acg_job_done_decode) and projected to tracking start
values (acg_acq_project), and the channel START.

Checked: the job-done record equals the model's (acg_model.acq.run_job on the model's band
samples, under the model's mask) and detects; the driver's decoding equals the model's; the
projected start values equal the acquisition unit page's formulas computed here ("Hypothesis
index": code phase at the start index, referred to the prompt tap as the architecture page's
delay line gives it; "Mixer": the bin's carrier word); the channel started on them runs, and
every epoch record it writes equals the model chain's records of a channel started on the
same values (TopTrackTestBase.model_track); a snapshot of the job's first samples taken through the
driver (acg_snap_arm, acg_snap_wait, the snapshot ring) equals the model's snapshot record
(acg_model.snap); power control read through the driver shows the block running, nothing
denied, accepted or stopped by a quiesce."""

from __future__ import annotations

import ctypes as C

import numpy as np
import pyuvm
from cocotb.triggers import Timer

import acg_model
from acg_model import acq as macq
from acg_model import acq_records as mrec
from acg_model import snap as msnap
from acg_model.acq_desc import encode_descriptor

from env.top.top_acq_base import (ACQ_A, ACQ_RATE, BIN_HZ, DESC_BASE, DESC_LOG2, MAP_BASE,
                                  MAP_SIZE_CODE, NCNC, NCOH, THR, TopAcqTestBase)
from env.top.top_track_base import PRNS, PROMPT_TAP
from env.top.track import Track
from fw import acg_lib as L
from fw.driver_host import acq_desc_struct
from fw.driver_steps import DriverSteps
from ral import rdl_map

IRQ = rdl_map.by_path("wearable")["ident.IRQ_ENABLE"]
IRQ_JOB_DONE = IRQ.field("job_done").mask
IRQ_RING_CORR_MAP = IRQ.field("ring_corr_map").mask
IRQ_ERRORS = sum(IRQ.field(n).mask for n in ("fe_error", "chan_overrun", "chan_cfg_error",
                                             "dma_error", "band_refused", "acq_error"))
CHAN_STATES = rdl_map.enum("chan_state_e")
ACQ_STATUS = rdl_map.enum("acq_status_e")
REC_JOB_DONE = 0x04
BEAT_BYTES = 16
JOB_BEATS = 11
TRACK_CHAN = 2
START_MARGIN = 1024
SNAP_BASE = 0x00_00A0_0000
SNAP_SIZE_CODE = 1
SNAP_SAMPLES = 512
SNAP_ABSOLUTE = rdl_map.enum("snap_mode_e")["SnapModeAbsolute"]
SNAP_OK = rdl_map.enum("snap_status_e")["SnapOk"]
PWR_RUN = rdl_map.enum("pwr_state_e")["PwrRun"]


@pyuvm.test()
class TopDriverAcqTest(DriverSteps, TopAcqTestBase):
    CODE_LEN = 63            # 126 hypotheses at 2x rate: within H = S T = 128 of one code
    SATS = 1
    POOL = (0, 1, 2, 3)
    EPOCHS = 6
    CLOSED = True
    SEED = 73
    BLOCK_SAMPLES = 9_000
    WATCHDOG_CYCLES = 20_000_000

    def connect_phase(self):
        super().connect_phase()
        self.connect_driver()
        self.map_records: list[tuple[int, bytes]] = []
        self._on_record = L.RECORD_FN(self._record)

    # ---- Scenario (one code, the wearable's sections) --------------------------------------------
    @property
    def taps(self) -> int:
        return self.acq_cfg.T

    def sky(self, rng) -> list:
        """One satellite within the four 500 Hz bins around 0 Hz."""
        chips = acg_model.gps_ca_chips(PRNS[0])[:self.CODE_LEN]
        return [acg_model.Satellite(
            chips=chips, code_phase_chips=float(rng.uniform(0, self.CODE_LEN)),
            doppler_hz=float(rng.uniform(-800, 300)), amplitude=self.AMPLITUDE,
            data_bits=rng.integers(0, 2, 64, dtype=np.uint8), bit_period_codes=320,
            carrier_phase_cycles=float(rng.uniform(0, 1)))]

    def descriptor(self, prn: int, tag: int, n0: int, handover: bool = False, templ: int = 0,
                   **fields):
        code = self.code_desc(prn, templ)
        rho = (self.taps - 1) * ACQ_A * self.code_rate_word()
        return macq.Descriptor(
            tag=tag, rate=ACQ_RATE, groups=0, ncoh=NCOH, ncnc=NCNC,
            phase_count=ACQ_A * self.CODE_LEN, thr=THR, qthr=self.qthr, start_idx=n0,
            dopp_centre=0, dopp_step=self.hz_word(BIN_HZ), code_rate=self.code_rate_word(),
            rho_chip=rho >> 32, rho_frac=rho & 0xFFFF_FFFF, handover=int(handover),
            codes=[code] * 4)

    def dwell_samples(self) -> int:
        return ACQ_A * (2 * NCOH * NCNC * self.taps + self.taps - 1)

    # ---- Driver side ---------------------------------------------------------------------------
    def _record(self, _arg, ring, index, addr, slot, nbytes):
        self.map_records.append((int(index), C.string_at(slot, int(nbytes))))

    async def check_identification(self) -> None:
        await self.fw.init()
        assert self.fw.dev.num_channels == self.cfg["num_channels"]
        assert 1 << self.fw.dev.gc_taps_log2 == self.taps

    async def set_up(self) -> None:
        self.engine = acg_model.loop.LoopEngine(self.cfg_name)
        await self.check_identification()
        await self.set_up_host([Track(c, None, 0.0, 0.0) for c in self.POOL], self.engine)
        await self.fw.ring_enable(1, MAP_BASE, MAP_SIZE_CODE, 0, 0)
        await self.fw.acq_enable(DESC_BASE, DESC_LOG2)
        # The epoch ring is the record scoreboard's (its host polls it): not in the handler's
        # interrupts.
        await self.fw.irq_enable(IRQ_JOB_DONE | IRQ_RING_CORR_MAP | IRQ_ERRORS)

    async def wait_job_done(self, limit_us: float = 5_000) -> list[int]:
        """The job-done interrupt, then the driver's handler; the job-done record's beats."""
        waited = 0.0
        while not int(self.dut.irq_job_done_o.value):
            await Timer(5, "us")
            waited += 5
            assert waited < limit_us, f"no job-done interrupt within {limit_us} us"
        status = L.u32()
        count = await self.fw.call("acg_irq_service", C.byref(self.fw.dev), self._on_record,
                                   None, C.byref(status))
        assert status.value & IRQ_JOB_DONE, f"IRQ_STATUS {status.value:#x}: no job done"
        assert not status.value & IRQ_ERRORS, f"IRQ_STATUS {status.value:#x}: error bits"
        self.report(f"driver: interrupt status {status.value:#x}, {count} map-ring records")
        jobs = [data for _, data in self.map_records if data[0] == REC_JOB_DONE]
        assert len(jobs) == 1, f"{len(jobs)} job-done records on the map ring"
        return [int.from_bytes(jobs[0][BEAT_BYTES * b:BEAT_BYTES * (b + 1)], "little")
                for b in range(JOB_BEATS)]

    # ---- Test ----------------------------------------------------------------------------------
    async def run_body(self):
        await self.set_up()
        await self.start_stream()
        samples = self.dwell_samples()
        await self.wait_written(samples + 256)
        n0 = L.u64()
        await self.fw.acq_start_index(0, samples, START_MARGIN, C.byref(n0))
        n0 = n0.value
        assert n0 + samples <= len(self.samples), f"start index {n0} beyond the played block"
        desc = self.descriptor(PRNS[0], tag=0x35, n0=n0)
        cdesc = acq_desc_struct(desc)
        packed = (C.c_uint8 * 128)()
        self.lib.acg_acq_desc_pack(C.byref(cdesc), packed)
        assert bytes(packed) == encode_descriptor(desc), "driver descriptor bytes differ"
        model = self.predict(desc)
        assert model.status == macq.AcqStatus.DETECTED, f"model: status {model.status!r}"
        await self.fw.acq_submit(C.byref(cdesc))
        beats = await self.wait_job_done()
        self.compare_job(beats, model, "of the driver's job")
        job = L.JobDone()
        raw = (C.c_uint8 * (BEAT_BYTES * JOB_BEATS)).from_buffer_copy(
            b"".join(b.to_bytes(BEAT_BYTES, "little") for b in beats))
        L.check("acg_job_done_decode",
                self.lib.acg_job_done_decode(raw, BEAT_BYTES * JOB_BEATS, C.byref(job)))
        want = mrec.decode_job_done(beats)
        assert (job.tag, job.status, job.n0, job.peak[0].hyp, job.peak[0].bin) == \
            (want.tag, want.status, want.n0, want.peaks[0].h, want.peaks[0].b)
        assert job.status == ACQ_STATUS["AcqDetected"]
        self.report(f"driver: job {job.tag:#x} detected, peak 0 hypothesis {job.peak[0].hyp} "
                    f"bin {job.peak[0].bin}, equal to the model's record")
        await self.snapshot(n0)
        await self.start_from_result(desc, job)
        await self.power_status()

    async def power_status(self) -> None:
        """Power control through the driver with no quiesce requested: running, nothing denied
        or accepted, no channel stopped by a quiesce, the cycle counter running and no lane
        gated (gating not allowed)."""
        status = L.PwrStatus()
        await self.fw.pwr_status(C.byref(status))
        assert (status.state, status.accepted, status.denied) == (PWR_RUN, 0, 0), \
            f"power status {L.as_dict(status)}"
        cycles = L.u64()
        gated = (L.u64 * 2)()
        await self.fw.pwr_counters(C.byref(cycles), gated, 0)
        assert cycles.value > 0 and gated[0] == 0, f"PWR_CYCLES {cycles.value}, gated {gated[0]}"
        stopped = (L.u32 * 1)()
        await self.fw.pwr_stopped_channels(stopped)
        assert stopped[0] == 0, f"PWR_QSTOP {stopped[0]:#x} without a quiesce"
        self.report(f"driver: power control running, {cycles.value} core cycles counted")

    async def snapshot(self, n0: int) -> None:
        """The job's first SNAP_SAMPLES band samples captured through the driver (absolute
        start, the snapshot ring, completion polled, the ring serviced) against the model's
        snapshot record (acg_model.snap) of the same samples."""
        await self.fw.ring_enable(2, SNAP_BASE, SNAP_SIZE_CODE, 0, 0)
        await self.fw.snap_arm(0, SNAP_ABSOLUTE, SNAP_SAMPLES, n0, 0)
        status = L.SnapStatus()
        await self.fw.snap_wait(C.byref(status))
        assert (status.busy, status.done, status.status, status.seq, status.first,
                status.delivered) == (0, 1, SNAP_OK, 1, n0, SNAP_SAMPLES), \
            f"snapshot status {L.as_dict(status)}"
        self.map_records.clear()
        count = await self.fw.ring_service(2, self._on_record, None)
        assert count == 1, f"{count} snapshot records"
        want = msnap.snapshot_records(self.band_i, self.band_q, n0, SNAP_SAMPLES, band=0, seq=1,
                                      comp_bits=self.cfg["sbuf_comp_bits"])[0]
        data = self.map_records[0][1]
        got = [int.from_bytes(data[BEAT_BYTES * b:BEAT_BYTES * (b + 1)], "little")
               for b in range(len(want))]
        bad = [b for b in range(len(want)) if got[b] != want[b]]
        assert not bad, f"snapshot record: beats {bad[:8]} differ from the model's"
        self.report(f"driver: snapshot of {SNAP_SAMPLES} samples from {n0}, {len(want)} beats "
                    f"equal to the model's record")

    async def start_from_result(self, desc, job) -> None:
        start = L.ChanStart()
        shadow = L.ChanShadow()
        await self.fw.acq_project(C.byref(acq_desc_struct(desc)), C.byref(job), 0,
                                  START_MARGIN, PROMPT_TAP, 0, C.byref(start), C.byref(shadow))
        # The pages' formulas.
        period = self.CODE_LEN << 32
        rho = ((desc.rho_chip << 32) | desc.rho_frac) % period
        h = job.peak[0].hyp
        phase = (rho + (start.start_idx - job.n0 + ACQ_A * (h - self.taps + 1))
                 * desc.code_rate) % period
        tap0 = (phase + PROMPT_TAP * desc.code_rate) % period
        carr = (desc.dopp_centre + (job.peak[0].bin - self.acq_cfg.B // 2) * desc.dopp_step) \
            % (1 << 32)
        got = ((start.code_chip << 32) | start.code_frac, shadow.carr_rate, shadow.code_rate)
        assert got == (tap0, carr, desc.code_rate), \
            f"projection {got}, pages' formulas {(tap0, carr, desc.code_rate)}"
        assert start.start_idx % 64 == 0 and start.start_idx > job.n0
        # The channel on those values; its records against the model's.
        gen = dict(acg_model.gps_ca_gen_cfg(PRNS[0]))
        gen["code_len"] = self.CODE_LEN
        track = Track(TRACK_CHAN, None, 0.0, 0.0)
        track.cfg = acg_model.make_chan_cfg(gen, band=0, epoch_periods=1,
                                            loop_closed=int(self.CLOSED))
        track.start = {"start_idx": start.start_idx, "code_chip": start.code_chip,
                       "code_frac": start.code_frac, "sec_idx": 0, "period_idx": 0,
                       "carr_phase": 0}
        track.shadow = {"code_rate": shadow.code_rate, "carr_rate": shadow.carr_rate,
                        "profile": 0, "tap_spacing": 0}
        await self.host.start_channel(track.chan, track.cfg, track.start, track.shadow)
        gen_id = self.host.gen[track.chan]
        self.model_track(track, self.band_i, self.band_q, self.engine, self.EPOCHS + 2)
        assert len(track.records) >= self.EPOCHS, "the played block is too short"
        self.run_sb.expect(track.chan, gen_id, track.records, self.EPOCHS)
        await self.wait_records()
        state = await self.host.chan_state(track.chan)
        assert state == CHAN_STATES["ChanRunning"], f"channel {track.chan}: state {state}"
        self.report(f"driver: channel {track.chan} started at {start.start_idx} from the "
                    f"result, {self.EPOCHS} records equal to the model's")
