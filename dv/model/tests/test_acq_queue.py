"""The job queue: descriptors fetched at TAIL up to the queue depth, dispatch by priority then
age among the fetched ones, HEAD written during the run, ring wrap addresses, refused and
invalid descriptors answered at their dispatch, descriptor and memory-code read errors that
stop the queue while the jobs already on their way complete."""

import numpy as np
import pytest
from acq_cases import random_samples

from acg_model import acq, codes

W = acq.acq_cfg("wearable")
BASE = 0x4_0000_0000


def _desc(tag, prio, **fields):
    code = acq.CodeDesc.lfsr(dict(codes.gps_ca_gen_cfg(tag % 32 + 1), code_len=255))
    desc = acq.Descriptor(tag=tag, prio=prio, ncoh=1, ncnc=1, phase_count=10, thr=0xFFFF,
                          code_rate=1 << 30, start_idx=16 * tag, codes=[code] * 4)
    for k, v in fields.items():
        setattr(desc, k, v)
    return desc


def _ring(descs, log2_size=4):
    mem = acq.SparseMemory()
    for i, d in enumerate(descs):
        mem.write(BASE + (i % (1 << log2_size)) * 128, acq.encode_descriptor(d))
    return mem


SAMPLES = {0: random_samples(np.random.default_rng(8), 8000, 3)}


def _queue(descs, head_writes, log2_size=4, mem=None, **kw):
    mem = mem or _ring(descs, log2_size)
    return acq.run_queue(W, BASE, log2_size, mem, head_writes, samples=SAMPLES, **kw)


def test_priority_then_age():
    prios = [1, 3, 2, 3, 7, 0]
    q = _queue([_desc(10 + i, p) for i, p in enumerate(prios)], [(0, 6)])
    # Fetched 0..3; 1 (prio 3, older than 3) goes; 4 is fetched and goes next (7); then 3,
    # 2, 0 and the late 5.
    assert q.order == [1, 4, 3, 2, 0, 5]
    assert [r.tag for r in q.results] == [11, 14, 13, 12, 10, 15]
    assert q.tail == 6 and not q.stopped
    # Each job's records are those of run_job on its descriptor.
    for r in q.results:
        ref = acq.run_job(SAMPLES, _desc(r.tag, 0), W)
        assert r.records == ref.records and r.index == r.tag - 10
    assert q.beats == [b for r in q.results for b in r.beats]


def test_depth_limits_the_choice():
    # Seven descriptors, the highest priority last: it waits until it is fetched (after the
    # third dispatch).
    prios = [0, 0, 0, 0, 0, 0, 7]
    q = _queue([_desc(20 + i, p) for i, p in enumerate(prios)], [(0, 7)])
    assert q.order == [0, 1, 2, 6, 3, 4, 5]


def test_head_written_during_run():
    descs = [_desc(30 + i, p) for i, p in enumerate([0, 0, 5, 5, 1])]
    q = _queue(descs, [(0, 2), (2, 5)])
    # Dispatch 0 and 1 see only slots 0, 1; then 2, 3, 4 arrive.
    assert q.order == [0, 1, 2, 3, 4]
    q = _queue(descs, [(0, 2), (1, 5)])
    assert q.order == [0, 2, 3, 4, 1]


def test_ring_wraps_and_slot_addresses():
    descs = [_desc(40 + i, 0) for i in range(3)]
    mem = acq.SparseMemory()
    q = acq.AcqQueue(W, BASE, 1, mem, samples=SAMPLES)
    assert [q.slot_addr(i) for i in range(4)] == [BASE, BASE + 128, BASE, BASE + 128]
    mem.write(BASE, acq.encode_descriptor(descs[0]))
    mem.write(BASE + 128, acq.encode_descriptor(descs[1]))
    q.run([(0, 2)])
    assert [r.tag for r in q.results] == [40, 41]
    mem.write(BASE, acq.encode_descriptor(descs[2]))   # slot 0 again, TAIL having passed it
    q.run([(0, 3)])
    assert [r.tag for r in q.results] == [40, 41, 42] and q.tail == 3


def test_enable_checks():
    with pytest.raises(ValueError):
        acq.AcqQueue(W, BASE + 0x800, 4, acq.SparseMemory())
    with pytest.raises(ValueError):
        acq.AcqQueue(W, BASE, 13, acq.SparseMemory())


def test_refused_and_invalid_answered_at_dispatch():
    descs = [_desc(50, 2), _desc(51, 1, rate=3), _desc(52, 0, start_mode=1, start_idx=10_000),
             _desc(53, 0)]
    q = _queue(descs, [(0, 4)], wr_idx=5000)
    assert q.order == [0, 1, 2, 3]
    # Job 50 runs; 51 and 52 are dispatched while it runs and answer at once, then 53 is
    # prepared; 50's record follows, then 53's.
    assert [(r.tag, int(r.status)) for r in q.results] == [(51, 16), (52, 8), (50, 0), (53, 0)]
    assert q.results[0].refused and not q.results[1].refused


def test_descriptor_read_error_stops_queue():
    descs = [_desc(60 + i, 0) for i in range(8)]
    mem = _ring(descs)
    mem.add_error(BASE + 5 * 128 + 16, BASE + 5 * 128 + 32, resp=2)
    q = _queue(descs, [(0, 8)], mem=mem)
    assert q.stopped and q.err_addr == BASE + 5 * 128 and q.err_resp == 2
    # Fetched 0..3, dispatch 0 (fetch 4), dispatch 1 while 0 runs (fetch 5 fails): 0 and 1
    # complete, 2..4 stay undispatched, 5 answers ReadError with no tag.
    assert q.order == [0, 1]
    got = [(r.index, r.tag, int(r.status)) for r in q.results]
    assert got == [(5, 0, 9), (0, 60, 0), (1, 61, 0)]
    # The failed read leaves TAIL at descriptor 5.
    assert q.tail == 5


def test_memory_code_read_error_stops_queue():
    descs = [_desc(70 + i, 0) for i in range(4)]
    descs[2].codes = [acq.CodeDesc.memory(0x8000, 255)] * 4
    mem = _ring(descs)
    mem.write(0x8000, bytes(32))
    mem.add_error(0x8010, 0x8020, resp=3)
    q = _queue(descs, [(0, 4)], mem=mem)
    assert q.stopped and q.err_addr == 0x8000 and q.err_resp == 3
    assert q.order == [0, 1, 2]
    got = [(r.tag, int(r.status)) for r in q.results]
    # 2 fails its code load while 1 runs: 0 and 1 complete, 3 is never dispatched.
    assert got == [(70, 0), (72, 9), (71, 0)]
    assert q.results[1].n0 == 16 * 72
    # The four descriptor reads were answered OKAY: TAIL counts them all.
    assert q.tail == 4


def test_handover_channels_carry_over():
    # Two confirming jobs take two different channels of the pool.
    from acq_cases import TEMPLATES, signal_job
    x, desc, _ = signal_job(handover=1)
    mem = _ring([desc, desc])
    q = acq.run_queue(W, BASE, 4, mem, [(0, 2)], samples={0: x}, templates=TEMPLATES,
                      channels=acq.HandoverChannels(pool=0b1100))
    assert [r.handover.chan for r in q.results] == [2, 3]
    assert q.channels.states == {2: 1, 3: 1}
