"""The host's handling of a results-DMA ring stopped on a write error, shared by the error
tests (results DMA unit page, "Error stop" and "When a record is dropped"; registers page,
RING_STATUS, RING_ERR_ADDR, RING_ERR_RESP, RING_DROPPED):

* quiesce(): the ring's input offers no new record, the record in progress is finished (a
  stopped ring takes and discards it), and every burst of the ring has its B response;
* check_stopped(): RING_STATUS shows stopped on an error and not running, RING_WR is at the
  record of the run's first failing burst (the scoreboard's stop record), RING_ERR_ADDR and
  RING_ERR_RESP log that burst's address and response with the valid bit;
* restart(): clear RING_STATUS [1] and enable the ring again, retrying an enable refused while
  the ring still drains (each refusal cleared by W1C), then release the input. Between the
  clear and the enable no record is offered: the specification discards such a record without
  counting it, so the host's count of losses would not be exact.

Each run is accounted in a RunTally: the records the ring took from its input, the records it
exposed and the records the host found missing (taken, never exposed). RING_DROPPED must have
grown by exactly the run's missing records once the ring could be enabled again (the count is
added one cycle after the ring becomes idle, and an enable needs an idle ring).
"""

from __future__ import annotations

import dataclasses

from cocotb.triggers import ClockCycles

from env.regs import regmap as rm

# Core cycles from the last B response of a ring to its idle state: the B crossing and the
# ring's own pipeline (unit page, "Clocks, resets and crossings"), with margin.
DRAIN_MARGIN = 48
RETRY_CYCLES = 32
MAX_REFUSALS = 20


@dataclasses.dataclass
class RunTally:
    runs: int = 0
    stops: int = 0
    taken: int = 0
    exposed: int = 0
    missing: int = 0
    counted: int = 0       # RING_DROPPED growth over the runs closed
    refusals: int = 0


def driver_of(test, r: int):
    return {rm.RING_EPOCH: test.epoch, rm.RING_MAP: test.map, rm.RING_SNAP: test.snap}[r]


def input_quiet(test, r: int) -> bool:
    drv = driver_of(test, r)
    if r == rm.RING_EPOCH:
        return not drv.offering()
    return drv.between_records()


async def quiesce(test, r: int, limit_cycles: int = 100_000) -> None:
    driver_of(test, r).set_hold(True)
    name = rm.RING_NAMES[r]
    await test.wait_for(f"{name} ring: input idle and every burst answered",
                        lambda: input_quiet(test, r) and not test.sb.outstanding[r],
                        limit_cycles, step=8)
    await ClockCycles(test.dut.clk_core_o, DRAIN_MARGIN)


async def check_stopped(test, r: int) -> tuple[int, int, int]:
    """The stopped ring's registers against the scoreboard; returns (RING_WR, error address,
    response)."""
    ring = test.sb.rings[r]
    name = rm.RING_NAMES[r]
    status = await test.regs.ring_read(r, rm.STATUS)
    assert status & rm.STATUS_ERR_STOP, f"{name} ring: RING_STATUS {status:#x}, stopped-on-" \
        f"error not set after its error response"
    assert not status & rm.STATUS_RUNNING, f"{name} ring: RING_STATUS {status:#x}: still " \
        f"running after its error response"
    wr = await test.regs.ring_read(r, rm.WR)
    assert ring.stop_record is not None, f"{name} ring: stopped, the scoreboard saw no error"
    assert wr == ring.stop_record, f"{name} ring: RING_WR = {wr}, the run's first failing " \
        f"burst carried record {ring.stop_record}"
    lo = await test.regs.ring_read(r, rm.ERR_ADDR_LO)
    hi = await test.regs.ring_read(r, rm.ERR_ADDR_HI)
    resp = await test.regs.ring_read(r, rm.ERR_RESP)
    addr = lo | (hi & 0xFF) << 32
    want_addr, want_resp, _ = ring.error_info
    assert addr == want_addr, f"{name} ring: RING_ERR_ADDR = {addr:#012x}, the run's first " \
        f"failing burst was at {want_addr:#012x}"
    assert resp == want_resp | rm.ERR_RESP_VALID, f"{name} ring: RING_ERR_RESP = {resp:#x}, " \
        f"expected response {want_resp} with the valid bit"
    ring.consume(wr, test.mem)
    if ring.errors:
        raise AssertionError(ring.errors[0])
    return wr, addr, resp


def close_run(test, r: int, tally: RunTally, wr: int) -> None:
    """Account the run that ends: every record taken is exposed or missing."""
    ring = test.sb.rings[r]
    tally.runs += 1
    tally.taken += ring.accepted
    tally.exposed += wr
    tally.missing += ring.accepted - wr


async def restart(test, r: int, size_code: int, tally: RunTally, count: int = 0,
                  missing: int | None = None) -> None:
    """Clear the error stop and enable the ring again (with its former geometry), check that
    RING_DROPPED grew by the closed run's missing records, then let its input offer records
    again."""
    name = rm.RING_NAMES[r]
    base = test.sb.rings[r].dropped_base
    await test.regs.ring_write(r, rm.STATUS, rm.STATUS_ERR_STOP)
    status = await test.regs.ring_read(r, rm.STATUS)
    assert not status & rm.STATUS_ERR_STOP, f"{name} ring: RING_STATUS {status:#x} after the " \
        f"W1C clear"
    for _ in range(MAX_REFUSALS):
        status = await try_enable(test, r, size_code, count)
        if status & rm.STATUS_RUNNING:
            break
        assert status & rm.STATUS_REFUSED, f"{name} ring: RING_STATUS {status:#x} after an " \
            f"enable: neither running nor refused"
        tally.refusals += 1
        await test.regs.ring_write(r, rm.STATUS, rm.STATUS_REFUSED)
        await ClockCycles(test.dut.clk_core_o, RETRY_CYCLES)
    else:
        raise AssertionError(f"{name} ring: enable refused {MAX_REFUSALS} times after every "
                             f"burst of the stopped run was answered")
    for offset, reg in ((rm.WR, "RING_WR"), (rm.RD, "RING_RD")):
        value = await test.regs.ring_read(r, offset)
        assert value == 0, f"{name} ring: {reg} = {value} after the enable"
    dropped = await test.regs.ring_read(r, rm.DROPPED)
    test.sb.rings[r].dropped_base = dropped
    tally.counted += dropped - base
    if missing is not None:
        assert dropped - base == missing, f"{name} ring: RING_DROPPED grew by {dropped - base} " \
            f"over a run that took {missing} records it never exposed"
    test.regs.set_poll(r, True)
    driver_of(test, r).set_hold(False)


async def try_enable(test, r: int, size_code: int, count: int) -> int:
    """One enable write with the ring's base; the status read after it."""
    ring = test.sb.rings[r]
    base = ring.base
    drop_ok = ring.drop_ok
    test.regs.set_poll(r, False)
    test.sb.ring_enabled(r, base, size_code, count, 0)
    ring.drop_ok = drop_ok
    await test.regs.ring_write(r, rm.CTRL, rm.ctrl_value(size_code, count))
    return await test.regs.ring_read(r, rm.STATUS)


async def handle_stop(test, r: int, size_code: int, tally: RunTally) -> None:
    """A ring stopped on an error: quiesce it, check it, account its run, restart it."""
    await quiesce(test, r)
    wr, _, _ = await check_stopped(test, r)
    tally.stops += 1
    ring = test.sb.rings[r]
    missing = ring.accepted - wr
    close_run(test, r, tally, wr)
    await restart(test, r, size_code, tally, missing=missing)


async def other_rings_running(test, stopped: int) -> None:
    """Every ring whose run got no error response of its own still runs."""
    for s in range(rm.NUM_RINGS):
        ring = test.sb.rings[s]
        if s == stopped or not ring.enabled or ring.stop_record is not None:
            continue
        status = await test.regs.ring_read(s, rm.STATUS)
        if ring.stop_record is not None:
            continue   # its own error arrived during the read
        assert status & rm.STATUS_RUNNING and not status & rm.STATUS_ERR_STOP, \
            f"{ring.name} ring: RING_STATUS {status:#x} while the {rm.RING_NAMES[stopped]} " \
            f"ring was stopped, without an error response of its own"
