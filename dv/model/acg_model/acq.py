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

Dwell (acq_dwell): one pass through the correlator
    Dwell: the acq_job_t of one dwell (absolute n0, per-group replica phase rho and chips).
    dwell_from_descriptor(desc, cfg, n0, mem=None) -> Dwell (codes loaded as the code load
    does: LFSR codes generated, memory codes read from mem; AcqReadError on a read error).
    run_dwell(samples, dwell, cfg, abort=None, keep=False) -> DwellResult:
        status (DWELL_OK, DWELL_OVERRUN, DWELL_BAND_STOPPED), final (T, S, B) final map N in
        memory order (None in bypass or when aborted), map() (G, H, B) the same by
        hypothesis, coherent [(C_I, C_Q)] per interval ((T, S, B) each; bypass or keep),
        peaks [Peak(g, h, b, amp)], floor, detected, rho_end [P_g(N T)] per group, wrap
        [Wrap(found, m, p)] per group (first period start in H <= m < N T), records (the
        dwell's map records, each a list of beats; none for a confirmation dwell),
        intervals_done, mac_cycles (N T, None when cut).
    samples: complex integer NumPy array of the job's band, index = absolute band sample
    index (or a dict band -> array). abort = (band sample index, DWELL_OVERRUN or
    DWELL_BAND_STOPPED): the first sample of the first read group that came back with that
    status.
    Building blocks: correlator_samples, replica_bits, partial_correlations (Z),
    mix (M), dump_order_hypotheses.

Job (acq_job)
    run_job(samples, desc, cfg, *, wr_idx=None, templates=None, mem=None, channels=None,
            abort=None) -> JobResult (abort may name its dwell: (index, kind, 'confirmation')):
        status, tag, n0, refused, detection, confirmation (DwellResult or None), confirmed,
        handover (Handover(chan, cfg, start, shadow) or None; cfg a chan_cfg_t dict, start
        chan_start_t, shadow chan_shadow_t), ho_values (the start values computed for a
        confirmed job, also when no channel took them), job_done (JobDone), records (the
        detection's map records then the job-done record, each a list of beats), beats (all
        beats in the order the unit writes them), mask (per job-done beat, the bits the model
        predicts), ho_tried, channels, mac_known, read_error.
    channels: HandoverChannels(pool, states, refuse=set(), mcode_loaded=None,
    loop_present=True): the ACQ_HO_POOL bits, the channel states, the channels whose handover
    command the scheduler refuses (a race the test sets up), the memory-code slots loaded.
    run_job leaves it unchanged; result.channels is the copy after the job (the taken
    channel ChanStarting, or ChanCfgError), result.ho_tried the channels the command went to.
    job_records(result) -> the beats of a job; acq_records.JOB_DONE_MASK / job_mask() give
    the bits the model predicts.

Job queue (acq_job)
    AcqQueue(cfg, base, log2_size, mem, *, samples, templates=None, channels=None,
             wr_idx=None, aborts=None): write_head(head), run(head_writes) -> results
    (JobResult per job in record order, index = ring index), order (ring indices in dispatch
    order), records, beats, tail (ACQ_TAIL: at the descriptor whose read failed after a read
    error), stopped, err_addr, err_resp.
    run_queue(cfg, base, log2_size, mem, head_writes, **kwargs) -> the AcqQueue after run().
    head_writes: (k, head) pairs, HEAD written before the k-th dispatch.
    Dispatch order: a job is dispatched when the correlator is idle and the next one when a
    job starts on the correlator (its code load overlaps the running job); each dispatch takes
    the fetched descriptor (at most QUEUE_DEPTH) of the highest priority, then the oldest.
    mem: an object with read(addr, length) -> bytes raising AcqReadError (SparseMemory is one;
    an AxiRam-like memory wrapped so that it raises works too).

Records (acq_records)
    amplitude_map_records, complex_map_records, map_header, decode_map_header,
    map_record_values, JobDone (.beats()), decode_job_done, Peak, JOB_DONE_MASK, job_mask,
    beats_to_bytes, bytes_to_beats.

Not modelled: cycle counts (the job-done record's correlator and job cycle fields are outside
the bit-exact contract: the model writes 0 there and JOB_DONE_MASK clears them; busy fraction,
handover latency), the register window, interrupts, the map ring's slots and back-pressure,
the AXI burst split of a read (the logged error address is that of the failing request).
"""

from .acq_desc import (ACQ_CFG_HANDSET, ACQ_CFG_WEARABLE, ACQ_CONFIGS,  # noqa: F401
                       CODE_DESC_MAX, DESC_BYTES, NO_CHANNEL, PEAK_COUNT, QUEUE_DEPTH, AcqCfg,
                       AcqStatus, CodeDesc, Descriptor, HoTemplate, acq_cfg, beats_to_bytes,
                       bytes_to_beats, check_descriptor, decode_descriptor, default_templates,
                       descriptor_beats, descriptor_errors, encode_descriptor)
from .acq_dwell import (CB_TABLE, DWELL_BAND_STOPPED, DWELL_OK,  # noqa: F401
                        DWELL_OVERRUN, SB_TABLE, AcqReadError, Dwell, DwellResult, DwellStatus,
                        Wrap, amplitude, bin_words, confirmation_dwell, correlator_samples,
                        dump_order_hypotheses, dwell_from_descriptor, dwell_samples, load_codes,
                        map_by_hypothesis, mix, noise_floor, partial_correlations, peak_list,
                        replica_bits, replica_end, replica_phases, replica_wrap, run_dwell)
from .acq_job import (AcqQueue, Handover, HandoverChannels, JobResult,  # noqa: F401
                      SparseMemory, allocate_channel, handover_values, job_records,
                      resolve_start, run_job, run_queue)
from .acq_records import (JOB_DONE_MASK, JobDone, Peak, amplitude_map_records,  # noqa: F401
                          complex_map_records, decode_job_done, decode_map_header, job_mask,
                          map_header, map_record_values)

