"""Reset assertion with a real edge.

Under random initial state an active-low reset input may start at 0 with no falling edge, so the
asynchronous resets never fire and the first clock edge samples random flops (and assertions
enabled by random synchronizer outputs). Every reset sequence therefore drives the resets high
and then low 100 ps later; at time 0 this is before the first edge of any harness clock."""

from cocotb.triggers import RisingEdge, Timer
from cocotb.utils import get_sim_time


async def assert_resets(handles) -> None:
    """Drive every handle all-ones, then all-zeros 100 ps later (a falling edge on each)."""
    handles = list(handles)
    for handle in handles:
        handle.value = (1 << len(handle)) - 1
    await Timer(100, "ps")
    for handle in handles:
        handle.value = 0


async def assert_top_resets(dut, hold_ps: int) -> None:
    """Assert every reset of acg_top with test_mode_i high, hold them for hold_ps, then return
    test_mode_i to 0 while they are still low. In simulation an asynchronous reset acts on an
    edge: a reset synchronizer whose random initial output is already 0 gives its domain no
    edge, and the domain's flops would keep random values until the first clock edge, where the
    bound checkers already sample them. With the synchronizers bypassed (integration page,
    test_mode_i) every domain sees the falling edge; the release that follows goes through the
    synchronizers as in operation. The caller releases the resets."""
    dut.test_mode_i.value = 1
    await assert_resets([dut.rst_core_ni, dut.rst_bus_ni, dut.rf_rst_ni])
    await Timer(hold_ps, "ps")
    dut.test_mode_i.value = 0
    await Timer(hold_ps // 4 + 1, "ps")


async def between_edges(clk, period_ps: int, rng, margin_ps: int = 150) -> int:
    """Returns at a random instant between two rising edges of clk, at least margin_ps from
    either (the instant of a one-sided reset that the other domain must not see between its
    edges); the time in ps."""
    await RisingEdge(clk)
    await Timer(rng.randint(margin_ps, period_ps - margin_ps), "ps")
    return int(get_sim_time("ps"))
