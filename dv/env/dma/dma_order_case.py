"""Traffic scenario of the results-DMA ordering tests: every ring and the read client busy
against a memory that uses one AXI4 ordering freedom, with a progress bound, and the evidence
the tests draw from the memory agent's monitor (as the scoreboard recorded it).

progress(): every record offered must be exposed within `limit` core cycles of the last offer;
otherwise the ring is stuck, and the failure says how many records the DMA had taken and neither
exposed nor counted as dropped (held) at that point.

write_bursts(): per write burst in AW order, its AW handshake cycle and the cycles of its first
and last W beat (W beats follow AW order, AXI4 having no WID), from the scoreboard's logs.
"""

from __future__ import annotations

from env.regs import regmap as rm
from env.dma.dma_test_base import DESC_OFFSET

SIZES = {rm.RING_EPOCH: 5, rm.RING_MAP: 3, rm.RING_SNAP: 3}


async def busy_rings(test, rounds: int = 3, epochs: int = 24, beat_records: int = 6,
                     reads: int = 4, limit: int = 20_000) -> None:
    for r, size in SIZES.items():
        await test.enable_ring(r, size_code=size)
        test.sb.rd_lag[r] = 40
    test.epoch.gap = 8
    test.map.idle_prob = test.snap.idle_prob = 0.2
    test.reader.busy_prob = 0.2
    for rnd in range(rounds):
        test.send_epochs(epochs)
        for r in (rm.RING_MAP, rm.RING_SNAP):
            test.send_beat_records(r, beat_records, 1, min(40, test.slot_beats[r]))
        for k in range(reads):
            test.reader.request(DESC_OFFSET + 0x1000 * rnd + 0x100 * k, 1 + 9 * k)
        await progress(test, limit)
        await test.drain(limit_cycles=200_000)
    await test.check_idle()
    await test.final_checks()


async def progress(test, limit: int) -> None:
    """All inputs taken and every record taken exposed within `limit` core cycles."""
    def held() -> int:
        return sum(ring.accepted - ring.wr_seen for ring in test.sb.rings if ring.enabled)

    def done() -> bool:
        return not test.inputs_busy() and held() == 0

    for _ in range(0, limit, 64):
        if done():
            return
        await test.sleep_cycles(64)
    if not done():
        waiting = test.epoch.busy() or test.map.busy() or test.snap.busy()
        taken = held()
        dropped = 0
        per_ring = []
        for r, ring in enumerate(test.sb.rings):
            if ring.enabled:
                lost = await test.regs.ring_read(r, rm.DROPPED) - ring.dropped_base
                dropped += lost
                per_ring.append(ring.accepted - ring.wr_seen - lost)
        raise AssertionError(f"stuck after {limit:,} cycles with {taken - dropped} records held "
                             f"(per ring {per_ring}; {taken} taken by the DMA and not exposed, "
                             f"{dropped} of them counted in RING_DROPPED), inputs still offering: "
                             f"{waiting}, "
                             f"{len(test.sb.aw_log)} write bursts, {test.sb.w_beats} W beats "
                             f"so far")


def write_bursts(sb) -> list[tuple[int, int, int, int]]:
    """(ring, AW cycle, first W cycle, last W cycle) of every write burst whose beats were all
    seen, in AW order."""
    out = []
    beat = 0
    for bid, _, beats, aw_cycle in sb.aw_log:
        if beat + beats > len(sb.w_cycles):
            break
        out.append((bid, aw_cycle, sb.w_cycles[beat], sb.w_cycles[beat + beats - 1]))
        beat += beats
    return out
