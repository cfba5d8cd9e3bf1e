"""Reset under traffic for the results-DMA tests: every ring and input busy, random pauses on
the memory, then the chosen resets asserted at a random moment. After the release every ring
register reads its reset value, idle_o is high and no burst starts; where the bus domain was
not reset, the AXI4 port finishes what it had started (every AW gets all its beats and its B,
since the memory model answers B only after the last beat). Then the rings are enabled again
and a new round of traffic must match the model from its first record."""

from __future__ import annotations

import contextlib
import random

from cocotb.triggers import ClockCycles, FallingEdge

from env.regs import regmap as rm
from env.dma.dma_mem import pause_random
from env.common.reset_edge import assert_resets

SIZES = {rm.RING_EPOCH: 3, rm.RING_MAP: 2, rm.RING_SNAP: 2}
# After a core reset alone, bus cycles in which the bus side may still issue a write burst it
# had loaded (the command in the AW register, or loaded before the bus side saw the reset, two
# or three bus edges; the memory may hold AWREADY back meanwhile).
LEFTOVER_BUS_CYCLES = 64


async def start_traffic(test, drop_ok: bool) -> None:
    for r, size in SIZES.items():
        await test.enable_ring(r, size_code=size)
        test.sb.rings[r].drop_ok = drop_ok and r == rm.RING_EPOCH
    test.epoch.gap = max(test.epoch.gap, 6)
    test.map.idle_prob = test.snap.idle_prob = 0.1
    test.send_epochs(60)
    for r in (rm.RING_MAP, rm.RING_SNAP):
        test.send_beat_records(r, 12, 1, min(32, test.slot_beats[r]))


async def reset_under_traffic(test, core: bool, bus: bool, delay_cycles: int, instant=None,
                              hold_cycles: int = 12, quiet_port: bool = True) -> str:
    """instant: a coroutine function that returns at the moment of the assertion (default: a
    falling core-clock edge). quiet_port: the test's register accesses are held off across the
    reset; a test that resets the bus side alone may leave them running (the register window is
    on the core reset), and then checks their answers itself."""
    rng = random.Random(test.SEED)
    test.mem.set_pause_all(lambda ch: pause_random(random.Random(rng.random()), 0.3))
    await start_traffic(test, drop_ok=True)
    await test.sleep_cycles(delay_cycles)
    aws_before = len(test.sb.aw_log)
    # No register access of the test may be in flight across the reset: the host stops
    # releasing records and the reset is asserted while the test holds the register port.
    for r in range(rm.NUM_RINGS):
        test.sb.rd_mode[r] = "hold"
        test.regs.set_poll(r, False)
    dut = test.dut
    handles = ([dut.rst_core_ni] if core else []) + ([dut.rst_bus_ni] if bus else [])
    async with (test.regs.lock if quiet_port else contextlib.nullcontext()):
        if instant is None:
            await FallingEdge(dut.clk_core_o)
            await assert_resets(handles)
        else:
            await instant()
            for handle in handles:
                handle.value = 0
        drivers = (test.epoch, test.map, test.snap)
        if core:
            for driver in drivers:
                driver.flush()
        else:
            # The producers are core-domain units that a bus reset does not reset: a record on
            # a port stays offered until the DMA takes it (after the reset, a disabled ring
            # takes and discards it); no new record is offered until the ports are quiet.
            for driver in drivers:
                driver.set_hold(True)
        for ring in test.sb.rings:
            ring.reset()
        if bus:
            test.sb.bus_reset()
        else:
            test.sb.core_reset(int(dut.bus_cycle_o.value) + LEFTOVER_BUS_CYCLES)
        await ClockCycles(dut.clk_core_o, hold_cycles)
        await FallingEdge(dut.clk_core_o if core else dut.clk_bus_o)
        for handle in handles:
            handle.value = 1
        await ClockCycles(dut.clk_core_o, 16)
    if not core:
        await test.wait_for("every record input at a record boundary after the bus reset",
                            lambda: not test.epoch.offering() and test.map.between_records()
                            and test.snap.between_records(), 4000, step=1)
        for driver in drivers:
            driver.flush()
            driver.set_hold(False)
    in_flight = sum(len(q) for q in test.sb.outstanding)
    # ---- Reset values ------------------------------------------------------------------------
    for r in range(rm.NUM_RINGS):
        for name, offset in rm.RING_REGS.items():
            value = await test.regs.ring_read(r, offset)
            assert value == 0, f"{rm.RING_NAMES[r]} ring: RING_{name} = {value:#x} after the reset"
    # ---- The bus finishes every burst it had started; nothing new starts ---------------------
    await test.wait_for("every write burst answered after the reset",
                        lambda: not any(test.sb.outstanding), 20_000, step=16)
    aws_after_reset = len(test.sb.aw_log)
    await test.sleep_cycles(2000)
    assert len(test.sb.aw_log) == aws_after_reset, "a write burst started after the reset " \
        "with every ring disabled"
    await test.check_idle()
    # ---- A new round matches the model from its first record --------------------------------
    test.mem.set_pause_all(lambda ch: None)
    for r in range(rm.NUM_RINGS):
        test.sb.rd_mode[r] = "follow"
    test.epoch.gap = 30
    await start_traffic(test, drop_ok=True)
    await test.drain(limit_cycles=300_000)
    await test.check_idle()
    await test.final_checks()
    for r in range(rm.NUM_RINGS):
        await test.check_slots(r)
    counts = [test.sb.rings[r].consumed for r in range(rm.NUM_RINGS)]
    return (f"reset after {aws_before} bursts with {in_flight} still open at the release "
            f"({test.sb.leftovers} issued after a core reset alone); "
            f"after the restart records per ring {counts}")
