"""Acquisition jobs and the job queue: start index, detection dwell, confirmation dwell,
confirmation rule, handover start values and channel allocation, statuses, the job-done record,
and the descriptor ring with priority dispatch and read errors (the acquisition unit page,
"Start index", "Confirmation and handover", "Job queue"). The API is listed in acg_model.acq.
"""

from __future__ import annotations

import dataclasses

from . import params
from .acq_desc import (DESC_BYTES, NO_CHANNEL, QUEUE_DEPTH, RING_SIZE_MAX, START_BEHIND,
                       AcqCfg, AcqStatus, CodeDesc, Descriptor, check_descriptor,
                       decode_descriptor, default_templates)
from .acq_dwell import (AcqReadError, Dwell, DwellResult, DwellStatus, confirmation_dwell,
                        dwell_from_descriptor, load_codes, run_dwell)
from .acq_records import JobDone, job_mask
from .codegen import chan_cfg_errors

MASK32 = (1 << 32) - 1
MASK48 = (1 << params.SAMPLE_IDX_WIDTH) - 1
HO_CANDIDATE_STATES = (params.CHAN_IDLE, params.CHAN_OVERRUN, params.CHAN_CFG_ERROR)
CONFIRM_HYP_TOL = 2
CONFIRM_BIN_TOL = 1

_ABORT_STATUS = {DwellStatus.OVERRUN: AcqStatus.OVERRUN,
                 DwellStatus.BAND_STOPPED: AcqStatus.BAND_STOPPED}


@dataclasses.dataclass
class Handover:
    """A channel START from the handover: chan (NO_CHANNEL when none took it), cfg the
    chan_cfg_t fields, start the chan_start_t fields, shadow the chan_shadow_t fields."""
    chan: int
    cfg: dict
    start: dict
    shadow: dict


@dataclasses.dataclass
class HandoverChannels:
    """Channel side of the handover. pool: the ACQ_HO_POOL bits (an int mask or a collection
    of channels); states: chan -> chan_state_e (absent: ChanIdle); refuse: channels whose
    handover command the scheduler refuses (the channel was started or left the pool since
    the choice); mcode_loaded: memory-code slots written since reset (None: all);
    loop_present: a loop engine exists (loop_closed is legal). run_job does not change it; the
    job's result carries a copy with the handed-over channel's new state."""
    pool: object = 0
    states: dict = dataclasses.field(default_factory=dict)
    refuse: set = dataclasses.field(default_factory=set)
    mcode_loaded: set | None = None
    loop_present: bool = True

    def copy(self) -> "HandoverChannels":
        pool = self.pool if isinstance(self.pool, int) else set(self.pool)
        return dataclasses.replace(self, pool=pool, states=dict(self.states),
                                   refuse=set(self.refuse),
                                   mcode_loaded=None if self.mcode_loaded is None
                                   else set(self.mcode_loaded))

    def in_pool(self, chan: int) -> bool:
        if isinstance(self.pool, int):
            return bool((self.pool >> chan) & 1)
        return chan in self.pool


@dataclasses.dataclass
class JobResult:
    """Outcome of one job. records: the job's records in the order the unit writes them (map
    records of the detection dwell, then the job-done record; a confirmation dwell dumps no
    map); mask: the bits of the job-done beats the model predicts (all but the two cycle
    fields); ho_tried: the channels the handover command went to, in order; channels: the
    channel side after the job; mac_known: every dwell ran to the end."""
    status: AcqStatus
    tag: int
    n0: int
    refused: bool
    detection: DwellResult | None
    confirmation: DwellResult | None
    confirmed: bool
    handover: Handover | None
    ho_values: Handover | None
    job_done: JobDone
    records: list
    mask: list
    index: int | None = None
    read_error: AcqReadError | None = None
    ho_tried: list = dataclasses.field(default_factory=list)
    channels: HandoverChannels | None = None
    mac_known: bool = True

    def mac_cycles(self) -> int | None:
        """Correlator items of the job's dwells (N T each), None when a dwell was cut."""
        if not self.mac_known:
            return None
        return sum(d.mac_cycles for d in (self.detection, self.confirmation) if d is not None)

    @property
    def beats(self) -> list[int]:
        return [beat for rec in self.records for beat in rec]


def job_records(result: JobResult) -> list[int]:
    """Every beat of a job in the order the unit writes them."""
    return result.beats


def _acg_cfg_dict(cfg: AcqCfg) -> dict:
    return {"mcode_slots": cfg.mcode_slots, "num_bands": cfg.num_bands,
            "num_profiles": cfg.num_profiles}


def resolve_start(desc: Descriptor, wr_idx: int | None) -> int:
    """n0 of a job: start_idx (mode 0) or wr_idx - start_idx (mode 1; negative: the job would
    start before sample 0)."""
    if int(desc.start_mode) == START_BEHIND:
        if wr_idx is None:
            raise ValueError("start mode 1 needs the band's write index at dispatch")
        return int(wr_idx) - int(desc.start_idx)
    return int(desc.start_idx)


def handover_values(desc: Descriptor, cfg, conf_dwell: Dwell, conf: DwellResult,
                    templates=None) -> Handover:
    """Channel start values of a confirmed job from the confirmation's peak 0 (g, h1, b1) and
    its replica's first period start at or after m = H (m_w, p_w)."""
    cfg = AcqCfg.from_cfg(cfg)
    templates = default_templates() if templates is None else templates
    peak = conf.peaks[0]
    wrap = conf.wrap[peak.g]
    if not wrap.found:
        raise ValueError("no period start at or after m = H in the confirmation dwell")
    A = 4 >> int(desc.rate)
    start_idx = conf_dwell.n0 + A * (wrap.m - peak.h + cfg.T - 1)
    carr_rate = (int(desc.dopp_centre) + (peak.b - cfg.B // 2) * int(desc.dopp_step)) & MASK32
    # The channel takes the description's bits: for a memory code the LFSR fields are the
    # overlaid address bits.
    code = CodeDesc.decode(desc.codes[peak.g].encode())
    tpl = templates[int(code.templ)]
    chan_cfg = {"band": int(desc.band), "code_src": code.code_src,
                "mcode_slot": code.mcode_slot, "code_len": code.code_len,
                "lfsr_a_len": code.lfsr_a_len, "lfsr_a_taps": code.lfsr_a_taps,
                "lfsr_a_init": code.lfsr_a_init, "lfsr_a_short": code.lfsr_a_short,
                "lfsr_b_len": code.lfsr_b_len, "lfsr_b_taps": code.lfsr_b_taps,
                "lfsr_b_init": code.lfsr_b_init, "boc_en": code.boc_en,
                "sec_len": int(tpl.sec_len), "sec_code": int(tpl.sec_code),
                "epoch_periods": int(tpl.epoch_periods), "loop_closed": int(tpl.loop_closed)}
    start = {"start_idx": start_idx & MASK48, "code_chip": wrap.p >> 32,
             "code_frac": wrap.p & MASK32, "sec_idx": 0, "period_idx": 0, "carr_phase": 0}
    shadow = {"code_rate": int(desc.code_rate), "carr_rate": carr_rate,
              "profile": int(tpl.profile), "tap_spacing": int(tpl.tap_spacing)}
    return Handover(NO_CHANNEL, chan_cfg, start, shadow)


def handover_cfg_errors(ho: Handover, cfg, channels: HandoverChannels) -> list[str]:
    """Why the scheduler would put the channel in ChanCfgError on this START (empty: legal)."""
    cfg = AcqCfg.from_cfg(cfg)
    errors = chan_cfg_errors(ho.cfg, ho.shadow, _acg_cfg_dict(cfg), channels.loop_present)
    if (int(ho.cfg["code_src"]) == params.CODE_SRC_MEMORY and channels.mcode_loaded is not None
            and int(ho.cfg["mcode_slot"]) not in channels.mcode_loaded):
        errors.append("memory-code slot not loaded")
    return errors


def allocate_channel(ho: Handover, cfg, channels: HandoverChannels):
    """(status, chan, tried): the lowest-numbered candidate (pool bit set, ChanIdle,
    ChanOverrun or ChanCfgError, not yet tried) that accepts the command gives HANDED_OVER,
    or HO_CFG_ERROR when the scheduler finds the configuration illegal; with none left,
    (NO_CHANNEL, NO_CHANNEL). tried lists every channel the command went to. The accepted
    channel's state changes in channels (ChanStarting or ChanCfgError)."""
    cfg = AcqCfg.from_cfg(cfg)
    tried = []
    for chan in range(cfg.num_channels):
        state = channels.states.get(chan, params.CHAN_IDLE)
        if not channels.in_pool(chan) or state not in HO_CANDIDATE_STATES:
            continue
        tried.append(chan)
        if chan in channels.refuse:
            continue
        if handover_cfg_errors(ho, cfg, channels):
            channels.states[chan] = params.CHAN_CFG_ERROR
            return AcqStatus.HO_CFG_ERROR, chan, tried
        channels.states[chan] = params.CHAN_STARTING
        return AcqStatus.HANDED_OVER, chan, tried
    return AcqStatus.NO_CHANNEL, NO_CHANNEL, tried


def _ended(desc: Descriptor | None, status: AcqStatus, *, n0: int = 0, refused: bool = False,
           index=None, read_error=None) -> JobResult:
    tag = int(desc.tag) if desc is not None else 0
    jd = JobDone(tag=tag, status=status, n0=n0 & MASK48)
    return JobResult(status=status, tag=tag, n0=n0, refused=refused, detection=None,
                     confirmation=None, confirmed=False, handover=None, ho_values=None,
                     job_done=jd, records=[jd.beats()], mask=job_mask(True), index=index,
                     read_error=read_error)


def _split_abort(abort):
    """(detection abort, confirmation abort) from (index, kind[, 'detection' |
    'confirmation'])."""
    if abort is None:
        return None, None
    if len(abort) == 3:
        which = abort[2]
        if which not in ("detection", "confirmation"):
            raise ValueError("an abort applies to 'detection' or 'confirmation'")
        pair = (abort[0], abort[1])
        return (pair, None) if which == "detection" else (None, pair)
    return tuple(abort), tuple(abort)


def run_job(samples, desc: Descriptor, cfg=None, *, wr_idx: int | None = None,
            templates=None, mem=None, channels: HandoverChannels | None = None,
            abort=None, index: int | None = None) -> JobResult:
    """One dispatched descriptor from its checks to its job-done record."""
    cfg = AcqCfg.from_cfg(cfg)
    channels = HandoverChannels() if channels is None else channels.copy()
    status = check_descriptor(desc, cfg)
    if status is not None:
        return _ended(desc, status, refused=True, index=index)
    n0 = resolve_start(desc, wr_idx)
    if n0 < 0:
        return _ended(desc, AcqStatus.START_INVALID, index=index)
    try:
        chips = load_codes(desc, cfg, mem)
    except AcqReadError as err:
        return _ended(desc, AcqStatus.READ_ERROR, n0=n0, index=index, read_error=err)
    det_abort, conf_abort = _split_abort(abort)
    det_dwell = dwell_from_descriptor(desc, cfg, n0, chips=chips)
    det = run_dwell(samples, det_dwell, cfg, det_abort)
    jd = JobDone(tag=int(desc.tag), n0=n0 & MASK48, floor=det.floor, peaks=list(det.peaks),
                 detected=int(det.detected))
    records = list(det.records)
    conf = None
    conf_dwell = None
    confirmed = False
    handover = None
    ho_values = None
    tried = []
    mac_known = det.mac_cycles is not None
    if det.status != DwellStatus.OK:
        # A cut detection dwell has no final map: no peaks, floor 0, no detection.
        status = _ABORT_STATUS[det.status]
    elif not det.detected:
        status = AcqStatus.DONE
    elif not int(desc.handover):
        status = AcqStatus.DETECTED
    else:
        conf_dwell = confirmation_dwell(det_dwell, det.rho_end, cfg)
        conf = run_dwell(samples, conf_dwell, cfg, conf_abort)
        mac_known = mac_known and conf.mac_cycles is not None
        if conf.status != DwellStatus.OK:
            status = _ABORT_STATUS[conf.status]
            jd.peaks = []
        else:
            jd.conf_floor = conf.floor
            jd.conf_peak = conf.peaks[0] if conf.peaks else None
            p0, p1 = det.peaks[0], conf.peaks[0]
            confirmed = (conf.detected and p1.g == p0.g
                         and abs(p1.h - p0.h) <= CONFIRM_HYP_TOL
                         and abs(p1.b - p0.b) <= CONFIRM_BIN_TOL)
            jd.confirmed = int(confirmed)
            if not confirmed:
                status = AcqStatus.NOT_CONFIRMED
            elif not conf.wrap[p1.g].found:
                status = AcqStatus.NO_BOUNDARY
            else:
                ho_values = handover_values(desc, cfg, conf_dwell, conf, templates)
                status, chan, tried = allocate_channel(ho_values, cfg, channels)
                if chan != NO_CHANNEL:
                    handover = dataclasses.replace(ho_values, chan=chan)
                    jd.ho_chan = chan
                    jd.ho_start = handover.start["start_idx"]
                    jd.handed_over = int(status == AcqStatus.HANDED_OVER)
    jd.status = status
    records.append(jd.beats())
    return JobResult(status=status, tag=int(desc.tag), n0=n0, refused=False, detection=det,
                     confirmation=conf, confirmed=confirmed, handover=handover,
                     ho_values=ho_values, job_done=jd, records=records,
                     mask=job_mask(mac_known), index=index, ho_tried=tried,
                     channels=channels, mac_known=mac_known)


# ---- Job queue ---------------------------------------------------------------------------------


@dataclasses.dataclass
class _Prepared:
    index: int
    desc: Descriptor
    n0: int


class AcqQueue:
    """The descriptor ring and job queue at transaction level.

    base, log2_size: ACQ_BASE and ACQ_SIZE (an enable the unit refuses raises ValueError);
    mem: system memory, an object with read(addr, length) -> bytes that raises AcqReadError
    for an erroring read (descriptors and memory codes); samples: band -> band samples;
    wr_idx: the band's write index at dispatch (int, dict band -> int, or a callable
    (band, ring index) -> int); aborts: ring index -> the abort of run_job.

    Schedule: the queue fetches descriptors at TAIL while it has fewer than QUEUE_DEPTH and
    TAIL != HEAD, incrementing TAIL once a descriptor's read is answered without an error (a
    failed read leaves TAIL at that descriptor), and refills an entry as soon as it is
    dispatched. A job is dispatched when the
    correlator is idle, and the next one as soon as a job starts on the correlator (its code
    load overlaps the running job); each dispatch takes the waiting descriptor of the highest
    priority, the oldest among equal priorities. A refused descriptor, a StartInvalid job and
    a job whose code read failed give their job-done record at their dispatch, a descriptor
    read error (tag 0) when it happens, in both cases before the records of the job running
    then; after a read error the jobs already dispatched complete and no other is dispatched.
    """

    def __init__(self, cfg, base: int, log2_size: int, mem, *, samples=None, templates=None,
                 channels: HandoverChannels | None = None, wr_idx=None, aborts=None):
        if base % 4096 or not 0 <= base < (1 << 40):
            raise ValueError("ACQ_BASE must be 4 KiB aligned and below 2^40")
        if not 1 <= log2_size <= RING_SIZE_MAX:
            raise ValueError("ACQ_SIZE must be 1..12")
        self.cfg = AcqCfg.from_cfg(cfg)
        self.base = base
        self.size = 1 << log2_size
        self.mem = mem
        self.samples = samples
        self.templates = templates
        self.channels = HandoverChannels() if channels is None else channels
        self.wr_idx = wr_idx
        self.aborts = aborts or {}
        self.head = 0
        self.tail = 0
        self.queue: list[tuple[int, Descriptor]] = []
        self.stopped = False
        self.err_addr: int | None = None
        self.err_resp: int | None = None
        self.dispatches = 0
        self.results: list[JobResult] = []
        self.order: list[int] = []

    @property
    def records(self) -> list[list[int]]:
        return [rec for res in self.results for rec in res.records]

    @property
    def beats(self) -> list[int]:
        return [beat for res in self.results for beat in res.beats]

    def write_head(self, head: int) -> None:
        self.head = int(head) & MASK32

    def slot_addr(self, index: int) -> int:
        return self.base + (index % self.size) * DESC_BYTES

    def _stop(self, err: AcqReadError) -> None:
        self.stopped = True
        self.err_addr = err.addr
        self.err_resp = err.resp

    def _fetch(self) -> None:
        while not self.stopped and len(self.queue) < QUEUE_DEPTH and self.tail != self.head:
            index = self.tail
            try:
                data = self.mem.read(self.slot_addr(index), DESC_BYTES)
            except AcqReadError as err:
                # TAIL stays at the descriptor whose read failed.
                self._stop(err)
                self.results.append(_ended(None, AcqStatus.READ_ERROR, index=index,
                                           read_error=err))
                return
            self.tail = (self.tail + 1) & MASK32
            self.queue.append((index, decode_descriptor(bytes(data))))

    def _band_wr_idx(self, band: int, index: int):
        if callable(self.wr_idx):
            return self.wr_idx(band, index)
        if isinstance(self.wr_idx, dict):
            return self.wr_idx.get(band)
        return self.wr_idx

    def _next_job(self, head_writes) -> _Prepared | None:
        """Dispatch until a job is ready to run (or none can be)."""
        while True:
            while head_writes and head_writes[0][0] <= self.dispatches:
                self.write_head(head_writes.pop(0)[1])
            self._fetch()
            if self.stopped or not self.queue:
                return None
            pick = max(range(len(self.queue)), key=lambda k: (int(self.queue[k][1].prio), -k))
            index, desc = self.queue.pop(pick)
            self.dispatches += 1
            self.order.append(index)
            # The freed entry is refilled at once; a read error there stops later dispatches,
            # not this one.
            self._fetch()
            status = check_descriptor(desc, self.cfg)
            if status is not None:
                self.results.append(_ended(desc, status, refused=True, index=index))
                continue
            n0 = resolve_start(desc, self._band_wr_idx(int(desc.band), index))
            if n0 < 0:
                self.results.append(_ended(desc, AcqStatus.START_INVALID, index=index))
                continue
            try:
                load_codes(desc, self.cfg, self.mem)
            except AcqReadError as err:
                self._stop(err)
                self.results.append(_ended(desc, AcqStatus.READ_ERROR, n0=n0, index=index,
                                           read_error=err))
                return None
            return _Prepared(index, desc, n0)

    def _run(self, job: _Prepared) -> None:
        desc = dataclasses.replace(job.desc, start_mode=0, start_idx=job.n0)
        res = run_job(self.samples, desc, self.cfg, templates=self.templates, mem=self.mem,
                      channels=self.channels, abort=self.aborts.get(job.index),
                      index=job.index)
        if res.channels is not None:
            self.channels = res.channels
        self.results.append(res)

    def run(self, head_writes=()) -> list[JobResult]:
        """Run until no job is left. head_writes: (k, head) pairs, HEAD written before the
        k-th dispatch (k = 0 first)."""
        writes = sorted(((int(k), int(h)) for k, h in head_writes), key=lambda w: w[0])
        prepared = None
        while True:
            if prepared is None:
                prepared = self._next_job(writes)
            if prepared is None:
                break
            running = prepared
            prepared = self._next_job(writes)
            self._run(running)
        for _, head in writes:
            self.write_head(head)
        return self.results


def run_queue(cfg, base: int, log2_size: int, mem, head_writes, **kwargs) -> AcqQueue:
    """AcqQueue(cfg, base, log2_size, mem, **kwargs).run(head_writes); returns the queue
    (results, order, records, tail, stopped, err_addr)."""
    queue = AcqQueue(cfg, base, log2_size, mem, **kwargs)
    queue.run(head_writes)
    return queue


class SparseMemory:
    """System memory for the model: regions of bytes at byte addresses, and address ranges
    whose reads answer an error (resp 2 SLVERR, 3 DECERR). read(addr, length) raises
    AcqReadError with the read's address when any byte falls in an error range; bytes
    nobody wrote read as 0."""

    def __init__(self):
        self.regions: dict[int, bytes] = {}
        self.errors: list[tuple[int, int, int]] = []

    def write(self, addr: int, data: bytes) -> None:
        self.regions[int(addr)] = bytes(data)

    def add_error(self, lo: int, hi: int, resp: int = 2) -> None:
        """Reads touching bytes lo .. hi - 1 fail."""
        self.errors.append((int(lo), int(hi), int(resp)))

    def read(self, addr: int, length: int) -> bytes:
        for lo, hi, resp in self.errors:
            if addr < hi and lo < addr + length:
                raise AcqReadError(addr, resp)
        out = bytearray(length)
        for base, data in self.regions.items():
            lo = max(base, addr)
            hi = min(base + len(data), addr + length)
            if lo < hi:
                out[lo - addr:hi - addr] = data[lo - base:hi - base]
        return bytes(out)
