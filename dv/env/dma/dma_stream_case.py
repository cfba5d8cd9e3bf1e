"""The coalesced epoch-record stream of the results-DMA utilization tests: a ring of 256 slots
with interrupt coalescing (count 16), records offered one per eight core cycles (eight beats
slightly faster than the bus takes them: 409.2 MHz against 400 MHz, so the DMA always has
data to send), a host that releases records promptly. Utilization is the fraction of bus
cycles with a W handshake from the first to the last W beat of the stream. Records the queue
drops are counted exactly in RING_DROPPED (the end checks)."""

from __future__ import annotations

import dataclasses

from env.regs import regmap as rm


@dataclasses.dataclass
class StreamResult:
    beats: int
    span: int
    util: float          # %
    bursts: int
    mean_beats: float


async def coalesced_stream(test, records: int, drain_cycles: int) -> StreamResult:
    r = rm.RING_EPOCH
    await test.enable_ring(r, size_code=8, count=16, timeout=4000)
    test.sb.rings[r].drop_ok = True
    # Six idle cycles and the handshake cycle after the driver sees ready: one record per
    # eight core cycles.
    test.epoch.gap = 6
    test.epoch.min_gap = 6
    first_w = len(test.sb.w_cycles)
    test.send_epochs(records)
    await test.drain(limit_cycles=drain_cycles)
    await test.check_idle()
    await test.final_checks()
    cycles = test.sb.w_cycles[first_w:]
    assert cycles, "no W beat"
    span = cycles[-1] - cycles[0] + 1
    bursts = test.bursts(r)
    return StreamResult(len(cycles), span, 100.0 * len(cycles) / span, len(bursts),
                        sum(n for _, n, _ in bursts) / len(bursts))
