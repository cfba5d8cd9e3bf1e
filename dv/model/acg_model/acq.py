"""Group-correlator acquisition unit: transaction-level, bit-exact reference model of the
acquisition unit page (doc/units/acq.rst), written from that page and the formats page only.

API
---
Configuration (acq_desc)
    acq_cfg('handset' | 'wearable' | dict | None) -> AcqCfg: S, T, B, Gmax, K, U, P, num_bands,
    num_channels, num_lanes, mcode_slots, num_profiles; H(groups), bins_total.
    ACQ_CFG_HANDSET, ACQ_CFG_WEARABLE: acg_cfg_t dicts (params style) with gc_sections,
    gc_taps, doppler_bins, gc_codes_max, acq_code_chips.

Descriptor (acq_desc)
    CodeDesc(code_src, boc_en, templ, mcode_slot, code_len, lfsr_a_len, lfsr_a_taps,
    lfsr_a_init, lfsr_a_short, lfsr_b_len, lfsr_b_taps, lfsr_b_init, mcode_addr);
    CodeDesc.lfsr(gen_cfg, **fields), CodeDesc.memory(addr, code_len, **fields).
    Descriptor(tag, prio, band, rate, groups, map_dump, bypass, handover, start_mode,
    map_shift, ncoh, ncnc, phase_count, thr, qthr, start_idx, dopp_centre, dopp_step,
    code_rate, rho_chip, rho_frac, codes=[CodeDesc] * 4).
    encode_descriptor(desc) -> 128 bytes; descriptor_beats(desc) -> 8 beats (128-bit ints);
    decode_descriptor(bytes | beats) -> Descriptor.
    check_descriptor(desc, cfg) -> AcqStatus of the first failing check, or None (accepted);
    descriptor_errors(desc, cfg) -> every failing check [(status, reason)].
    HoTemplate(epoch_periods, loop_closed, profile, tap_spacing, sec_len, sec_code): .regs()
    gives ACQ_TEMPLATE[t][0..4], HoTemplate.from_regs(words).
    AcqStatus (IntEnum of the statuses).

Dwell (this module): one pass through the correlator
    Dwell: the acq_job_t of one dwell (absolute n0, per-group replica phase rho and chips).
    dwell_from_descriptor(desc, cfg, n0, mem=None) -> Dwell (codes loaded as the code load
    does: LFSR codes generated, memory codes read from mem; AcqReadError on a read error).
    run_dwell(samples, dwell, cfg, abort=None, keep=False) -> DwellResult:
        status (DWELL_OK, DWELL_OVERRUN, DWELL_BAND_STOPPED), final (T, S, B) final map N in
        memory order (None in bypass or when aborted), map() (G, H, B) the same by
        hypothesis, coherent [(C_I, C_Q)] per interval ((T, S, B) each; bypass or keep),
        peaks [Peak(g, h, b, amp)], floor, detected, rho_end [P_g(N T)] per group, wrap
        [Wrap(found, m, p)] per group (first period start at or after m = H), records (the
        dwell's map records, each a list of beats), intervals_done, mac_cycles.
    samples: complex integer NumPy array of the job's band, index = absolute band sample
    index (or a dict band -> array). abort = (band sample index, DWELL_OVERRUN or
    DWELL_BAND_STOPPED): the first sample of the first read group that came back with that
    status.
    Building blocks: correlator_samples, replica_bits, partial_correlations (Z),
    mix (M), dump_order_hypotheses.

Job (this module)
    run_job(samples, desc, cfg, *, wr_idx=None, templates=None, mem=None, channels=None,
            abort=None) -> JobResult:
        status, tag, n0, refused, detection, confirmation (DwellResult or None), confirmed,
        handover (Handover(chan, cfg, start, shadow) or None; cfg a chan_cfg_t dict, start
        chan_start_t, shadow chan_shadow_t), ho_values (the start values computed for a
        confirmed job, also when no channel took them), job_done (JobDone), records (map
        records then the job-done record, each a list of beats), beats (all beats in the
        order the unit writes them).
    channels: HandoverChannels(pool, states, refuse=(), mcode_loaded=None, loop_present=True):
    the ACQ_HO_POOL bits, the channel states, the channels whose handover START the
    scheduler refuses (a race the test sets up), the memory-code slots loaded.
    job_records(result) -> the beats of a job; acq_records.JOB_DONE_MASK / job_mask() give
    the bits the model predicts.

Job queue (this module)
    AcqQueue(cfg, base, log2_size, mem, *, samples, templates=None, channels=None,
             wr_idx=None, aborts=None): write_head(head), run(), results, tail, stopped,
             err_addr; run_queue(...) the same in one call.
    Dispatch order: a job is dispatched when the previous one has started on the correlator
    (its code load overlaps the running job); among the fetched descriptors (at most
    QUEUE_DEPTH) the highest priority, then the oldest.

Records (acq_records)
    amplitude_map_records, complex_map_records, map_header, decode_map_header,
    map_record_values, JobDone (.beats()), decode_job_done, Peak, JOB_DONE_MASK, job_mask,
    beats_to_bytes, bytes_to_beats.

Not modelled: cycle counts other than mac_cycles (job cycles, busy fraction, handover latency),
the register window, interrupts, the map ring's slots and back-pressure, the AXI burst split
of a read (the logged error address is the request's, which the model does not know).
"""

from __future__ import annotations

import dataclasses
import enum

import numpy as np

from . import params
from .acq_desc import (AcqCfg, AcqStatus, CodeDesc, Descriptor, HoTemplate,  # noqa: F401
                       acq_cfg, check_descriptor, decode_descriptor, descriptor_beats,
                       descriptor_errors, encode_descriptor)
from .acq_records import JobDone, Peak  # noqa: F401

MASK32 = (1 << 32) - 1


class DwellStatus(enum.IntEnum):
    """dwell_status_e."""
    OK = 0
    OVERRUN = 1
    BAND_STOPPED = 2


DWELL_OK = DwellStatus.OK
DWELL_OVERRUN = DwellStatus.OVERRUN
DWELL_BAND_STOPPED = DwellStatus.BAND_STOPPED


class AcqReadError(Exception):
    """An AXI read (descriptor or memory code) answered SLVERR (2) or DECERR (3)."""

    def __init__(self, addr: int, resp: int = 2):
        super().__init__(f"read error {resp} at {addr:#x}")
        self.addr = addr
        self.resp = resp


@dataclasses.dataclass
class Dwell:
    """One dwell (acq_job_t): absolute start n0, the job's fields, per code group g the
    replica phase rho[g] (chips x 2^32 at correlator sample 0), the chips (uint8 0/1, one code
    period) and boc_en[g]."""
    n0: int
    rate: int
    groups: int
    code_rate: int
    dopp_centre: int
    dopp_step: int
    qthr: int
    phase_count: int
    ncoh: int
    ncnc: int
    rho: list
    chips: list
    boc_en: list
    thr: int = 0
    map_shift: int = 0
    map_dump: int = 0
    bypass: int = 0
    band: int = 0
    tag: int = 0
    confirm: int = 0


@dataclasses.dataclass
class Wrap:
    """First code-period start of a group's replica at or after m = H: found, m_w, p_w."""
    found: bool
    m: int = 0
    p: int = 0


@dataclasses.dataclass
class DwellResult:
    status: DwellStatus
    final: np.ndarray | None
    coherent: list
    peaks: list
    floor: int
    detected: bool
    rho_end: list
    wrap: list
    records: list
    intervals_done: int
    mac_cycles: int | None
    x: np.ndarray | None = None


@dataclasses.dataclass
class Handover:
    chan: int
    cfg: dict
    start: dict
    shadow: dict


@dataclasses.dataclass
class HandoverChannels:
    """Channel side of the handover: pool (ACQ_HO_POOL bits as an int mask or channel list),
    states (chan -> chan_state_e; absent means ChanIdle), refuse (channels whose handover START
    the scheduler refuses), mcode_loaded (memory-code slots loaded since reset; None: all),
    loop_present (the block has a loop engine: loop_closed is legal)."""
    pool: object = 0
    states: dict = dataclasses.field(default_factory=dict)
    refuse: set = dataclasses.field(default_factory=set)
    mcode_loaded: set | None = None
    loop_present: bool = True


@dataclasses.dataclass
class JobResult:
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

    @property
    def beats(self) -> list[int]:
        return [beat for rec in self.records for beat in rec]


def dwell_from_descriptor(desc: Descriptor, cfg, n0: int, mem=None) -> Dwell:
    raise NotImplementedError


def run_dwell(samples, dwell: Dwell, cfg=None, abort=None, keep: bool = False) -> DwellResult:
    raise NotImplementedError


def run_job(samples, desc: Descriptor, cfg=None, *, wr_idx: int | None = None,
            templates=None, mem=None, channels: HandoverChannels | None = None,
            abort=None) -> JobResult:
    raise NotImplementedError


def job_records(result: JobResult) -> list[int]:
    """Every beat of a job in the order the unit writes them."""
    return result.beats
