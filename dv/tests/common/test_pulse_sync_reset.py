"""acg_pulse_sync: one-sided resets at random phases under traffic; no pulse created or doubled."""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer, ValueChange
from cocotb.utils import get_sim_time

from sim.watchdog import CycleWatchdog

PULSES = 600
RESETS = 80


@cocotb.test()
async def pulse_sync_reset(dut):
    """Random pulses sent whenever src_busy_o is low, with resets of one side at random instants.

    The reset scheme of the crossing cells (common cells page, "Reset scheme of the crossing
    cells", "Consequences"): a reset of either side empties the crossing, none is created or
    duplicated; a pulse in flight at a destination reset is lost; one in flight at a source
    reset is delivered once if it reaches the destination before the destination sees the clear
    (Stages to Stages + 1 destination edges after the assertion), and lost otherwise. Checks:
    every dst_pulse_o lasts one destination cycle and answers a source pulse still in flight
    (sent and not voided: no destination reset asserted between the send and the destination
    edge, no source reset asserted more than Stages + 1 destination periods, plus one period for
    the phase of the first edge, before that edge); a pulse not voided by a reset arrives
    exactly once (a pulse the source takes in the Stages + 1 source cycles, plus one, after a
    destination reset, before it sees the clear, may be dropped: "a source may still accept, in
    those cycles after a destination reset, words that the clear then drops"); dst_pulse_o never
    rises between destination edges while the destination reset is high (a consumer flop would
    see a pulse that was never sent); src_busy_o falls within a bound after every pulse and
    after every reset release; pulses cross again after each reset. The source holds its pulses
    from three source cycles before each assertion until the release, so no pulse meets the
    reset on the input (that would be a protocol error), and drives a pulse in the source cycle
    in which it sees src_busy_o low (the handshake rule: a pulse only while src_busy_o is low,
    also while the crossing is not linked).
    """
    src_ps = int(cocotb.plusargs["src_clk_period_ps"])
    dst_ps = int(cocotb.plusargs["dst_clk_period_ps"])
    stages = int(cocotb.plusargs["stages"])
    watchdog = CycleWatchdog(dut.src_clk, 400 * PULSES).start()
    dut.src_rst_ni.value = 0
    dut.dst_rst_ni.value = 0
    dut.src_pulse_i.value = 0
    for _ in range(5):
        await RisingEdge(dut.src_clk)
        await RisingEdge(dut.dst_clk)
    dut.src_rst_ni.value = 1
    dut.dst_rst_ni.value = 1

    # A pulse in flight: its send time; None when nothing is outstanding.
    state = {"sent_ps": None, "last_reset_ps": -1, "last_reset": {"src": -1, "dst": -1},
             "arrived": 0, "lost": 0, "dst_edge_ps": -1,
             "resets": {"src": 0, "dst": 0}, "hold": False}

    async def reset_watch(rst, side):
        while True:
            await FallingEdge(rst)
            state["last_reset_ps"] = int(get_sim_time("ps"))
            state["last_reset"][side] = state["last_reset_ps"]

    # A source reset reaches the destination as a clear Stages to Stages + 1 destination edges
    # after its assertion; the first of those edges comes up to one period after it.
    src_reset_reach_ps = (stages + 2) * dst_ps

    # A destination reset reaches the source the same way, in source periods.
    dst_reset_reach_ps = (stages + 2) * src_ps

    def voided_at(sent, edge_ps):
        dst_r = state["last_reset"]["dst"]
        src_r = state["last_reset"]["src"]
        return (sent < dst_r < edge_ps) or (sent < src_r and edge_ps > src_r + src_reset_reach_ps)

    async def dst_edges():
        last = False
        while True:
            await RisingEdge(dut.dst_clk)
            edge_ps = int(get_sim_time("ps"))
            state["dst_edge_ps"] = edge_ps
            await ReadOnly()
            pulse = bool(int(dut.dst_pulse_o.value))
            assert not (pulse and last), "dst_pulse_o high in two consecutive cycles"
            if pulse:
                sent = state["sent_ps"]
                assert sent is not None, f"dst_pulse_o at {edge_ps} ps with no pulse in flight"
                assert not voided_at(sent, edge_ps), f"dst_pulse_o at {edge_ps} ps for a pulse " \
                    f"sent at {sent} ps and voided by a reset (last resets {state['last_reset']})"
                state["sent_ps"] = None
                state["arrived"] += 1
            last = pulse

    async def dst_rise_watch():
        while True:
            await ValueChange(dut.dst_pulse_o)
            t = int(get_sim_time("ps"))
            await ReadOnly()
            if int(dut.dst_pulse_o.value) and int(dut.dst_rst_ni.value):
                assert t == state["dst_edge_ps"], \
                    f"dst_pulse_o rose at {t} ps, between destination edges"

    cocotb.start_soon(reset_watch(dut.src_rst_ni, "src"))
    cocotb.start_soon(reset_watch(dut.dst_rst_ni, "dst"))
    cocotb.start_soon(dst_edges())
    cocotb.start_soon(dst_rise_watch())

    ratio = max(1, dst_ps // src_ps)
    busy_limit = 2 * (stages + 3) * (ratio + 1) + 12

    async def wait_not_busy(what):
        for _ in range(busy_limit):
            await RisingEdge(dut.src_clk)
            await ReadOnly()
            if not int(dut.src_busy_o.value):
                return
        raise AssertionError(f"src_busy_o high for over {busy_limit} cycles {what}")

    async def resetter():
        for _ in range(RESETS):
            for _ in range(random.randrange(10, 60)):
                await RisingEdge(dut.src_clk)
            src_side = random.random() < 0.6
            rst, clk, period = (dut.src_rst_ni, dut.src_clk, src_ps) if src_side else \
                (dut.dst_rst_ni, dut.dst_clk, dst_ps)
            # No pulse on the input at the assertion: a pulse while the reset makes the cell
            # busy is a protocol error of the source, not a case of this test.
            state["hold"] = True
            for _ in range(3):
                await RisingEdge(dut.src_clk)
            await RisingEdge(clk)
            await Timer(random.randrange(1, period), "ps")
            rst.value = 0
            state["resets"]["src" if src_side else "dst"] += 1
            for _ in range(random.randrange(1, 6)):
                await RisingEdge(clk)
            await Timer(random.randrange(1, period), "ps")
            rst.value = 1
            state["hold"] = False

    resets_done = cocotb.start_soon(resetter())
    await wait_not_busy("after the first reset")
    sent = 0
    busy_run = 0
    while sent < PULSES or not resets_done.done():
        await RisingEdge(dut.src_clk)
        for _ in range(random.choice([0, 0, 1, 3])):
            await RisingEdge(dut.src_clk)
        await ReadOnly()
        in_reset = not (int(dut.src_rst_ni.value) and int(dut.dst_rst_ni.value))
        busy = bool(int(dut.src_busy_o.value))
        busy_run = busy_run + 1 if busy and not in_reset and not state["hold"] else 0
        assert busy_run < busy_limit, f"src_busy_o high for over {busy_limit} checks with " \
            "both resets released"
        if state["hold"] or busy or in_reset:
            continue
        # busy is low in this source cycle: the pulse is driven in it and taken at its end.
        await Timer(1, "ps")
        if state["sent_ps"] is not None:
            # Lost to a reset after its send, or sent in the source cycles after a destination
            # reset before the source saw the clear (the page: a source may still accept then,
            # and the clear drops it).
            after_dst = state["sent_ps"] - state["last_reset"]["dst"]
            voided = state["sent_ps"] < state["last_reset_ps"] or \
                0 <= after_dst <= dst_reset_reach_ps
            assert voided, f"src_busy_o low at {get_sim_time('ps')} ps while the pulse sent at " \
                f"{state['sent_ps']} ps is in flight and no reset came (last resets " \
                f"{state['last_reset']})"
            state["lost"] += 1
        dut.src_pulse_i.value = 1
        state["sent_ps"] = int(get_sim_time("ps"))
        sent += 1
        await RisingEdge(dut.src_clk)
        dut.src_pulse_i.value = 0
    await resets_done
    await wait_not_busy("at the end")
    for _ in range(20):
        await RisingEdge(dut.dst_clk)
    if state["sent_ps"] is not None:
        assert state["sent_ps"] < state["last_reset_ps"], "last pulse never arrived"
        state["lost"] += 1
    dut._log.info(f"pulses sent {sent}, arrived {state['arrived']}, lost to resets "
                  f"{state['lost']}, resets {state['resets']}")
    assert state["arrived"] + state["lost"] == sent, "pulse count does not add up"
    assert state["resets"]["src"] and state["resets"]["dst"], "both sides must be reset"
    assert state["arrived"] > sent // 2, "too few pulses crossed"
    watchdog.stop()
