"""The error-stop scenario of the results-DMA tests (formats page, "Rings and ring indices";
interfaces page, RING_STATUS, RING_ERR_ADDR, RING_ERR_RESP): one ring gets an error response
on a chosen write burst while the other rings carry traffic. The failing ring must stop with
RING_WR at the record of that burst, log the burst address and the response, raise one error
event, write nothing of the records offered after the stop, and leave the other rings'
records intact; after the W1C clear and a new enable it runs again."""

from __future__ import annotations

from env.regs import regmap as rm
from env.dma.planned_error import PlannedError


async def error_stop(test, bad: int, resp: int, skip: int, others=(rm.RING_EPOCH,
                     rm.RING_MAP, rm.RING_SNAP)) -> str:
    others = [r for r in others if r != bad]
    sizes = {rm.RING_EPOCH: 5, rm.RING_MAP: 2, rm.RING_SNAP: 2}
    for r in [bad] + others:
        await test.enable_ring(r, size_code=sizes[r])
    test.epoch.gap = 30
    test.map.idle_prob = test.snap.idle_prob = 0.3
    test.mem.plan_error(PlannedError(resp=resp, id=bad, skip=skip, count=1))
    ring = test.sb.rings[bad]

    def traffic(n_epoch: int, n_beat: int, stopped=None) -> None:
        test.send_epochs(n_epoch)
        for r in (rm.RING_MAP, rm.RING_SNAP):
            if r == bad:
                # Short records that the ring's queue takes at once: the input is idle when
                # the ring stops (what a stopped beat ring does with its input is not
                # specified), and the later records go to the other rings only.
                if stopped is None:
                    test.send_beat_records(r, n_beat, 1, 3)
            else:
                test.send_beat_records(r, n_beat, 1, min(24, test.slot_beats[r]))

    traffic(40, 10)
    await test.wait_for("the error event", lambda: test.sb.error_events, 100_000, step=16)
    # Records offered from here on must never reach the stopped ring's memory.
    ring.accepted_at_stop_seen = ring.accepted
    given = [g for g in test.mem.given if g.write]
    assert len(given) == 1, f"{len(given)} error responses given, one planned"
    burst = given[0]
    if bad == rm.RING_EPOCH:
        ring.drop_ok = True
    traffic(20, 6, stopped=bad)
    await test.drain(rings=others, limit_cycles=200_000)
    await test.sleep_cycles(2000)
    # ---- The stopped ring ---------------------------------------------------------------
    status = await test.regs.ring_read(bad, rm.STATUS)
    assert status & rm.STATUS_ERR_STOP, f"RING_STATUS {status:#x}: stopped-on-error not set"
    assert not status & rm.STATUS_RUNNING, f"RING_STATUS {status:#x}: still running"
    wr = await test.regs.ring_read(bad, rm.WR)
    assert ring.stop_record is not None, "the scoreboard saw no failing burst"
    assert wr == ring.stop_record, f"RING_WR = {wr}, the failing burst carried record " \
        f"{ring.stop_record}"
    lo = await test.regs.ring_read(bad, rm.ERR_ADDR_LO)
    hi = await test.regs.ring_read(bad, rm.ERR_ADDR_HI)
    err_resp = await test.regs.ring_read(bad, rm.ERR_RESP)
    addr = lo | (hi & 0xFF) << 32
    assert addr == burst.addr, f"RING_ERR_ADDR = {addr:#012x}, the failing burst was at " \
        f"{burst.addr:#012x}"
    assert err_resp == (resp | rm.ERR_RESP_VALID), f"RING_ERR_RESP = {err_resp:#x}, " \
        f"expected response {resp} with the valid bit"
    assert len(test.sb.error_events) == 1, f"{len(test.sb.error_events)} error events"
    assert ring.error_bursts >= 1
    ring.consume(wr, test.mem)
    if ring.errors:
        raise AssertionError(ring.errors[0])
    # ---- The other rings: every record exposed and matched --------------------------------
    for r in others:
        other = test.sb.rings[r]
        assert other.stop_record is None, f"{other.name} ring saw an error"
        assert other.pending() == 0, f"{other.name} ring: {other.pending()} records not " \
            f"exposed after the {ring.name} ring stopped"
        status = await test.regs.ring_read(r, rm.STATUS)
        assert status & rm.STATUS_RUNNING and not status & rm.STATUS_ERR_STOP, \
            f"{other.name} ring: RING_STATUS {status:#x} after another ring's error"
    await test.final_checks(rings=others)
    # ---- Clear, re-enable, run again ---------------------------------------------------------
    await test.regs.ring_write(bad, rm.STATUS, rm.STATUS_ERR_STOP)
    status = await test.regs.ring_read(bad, rm.STATUS)
    assert not status & rm.STATUS_ERR_STOP, f"RING_STATUS {status:#x} after the W1C clear"
    test.mem.plans.clear()
    await test.disable_ring(bad)
    await test.check_idle()
    await test.enable_ring(bad, size_code=sizes[bad])
    traffic(12, 4)
    await test.drain(limit_cycles=200_000)
    await test.check_idle()
    await test.final_checks()
    return (f"{ring.name} ring stopped at record {wr} on {rm_resp(resp)} at "
            f"{burst.addr:#012x}; other rings intact; restarted with {ring.consumed} records")


def rm_resp(resp: int) -> str:
    return {rm.RESP_SLVERR: "SLVERR", rm.RESP_DECERR: "DECERR"}.get(resp, str(resp))
