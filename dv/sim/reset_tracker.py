"""Records when any of a set of active-low resets asserts and tells its listeners."""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly
from cocotb.utils import get_sim_time


class ResetTracker:
    """Watches active-low resets; every assertion is stamped and reported to listeners.

    Ordering: a transfer taken at a clock edge that coincides with the reset assertion happened
    before the reset (the simulator evaluates the edge before the testbench writes the reset),
    so the listeners run in the read-only phase of the assertion's time step, after the monitors
    have committed the transfers of that step. A monitor discards a transfer that it observed
    before an assertion strictly earlier than the clock edge that would have taken it.
    """

    def __init__(self, resets):
        self.resets = list(resets)
        self.last_assert_ps = -1
        self.last_assert_of = {id(rst): -1 for rst in self.resets}
        self.assert_count = 0
        self._listeners = []
        self._tasks = []

    def add_listener(self, fn) -> None:
        self._listeners.append(fn)

    def start(self) -> "ResetTracker":
        self._tasks = [cocotb.start_soon(self._watch(rst)) for rst in self.resets]
        return self

    def voids(self, observed_ps: int, edge_ps: int, rst=None) -> bool:
        """True when a reset (rst alone if given) asserted after observed_ps and strictly
        before edge_ps."""
        last = self.last_assert_ps if rst is None else self.last_assert_of.get(id(rst), -1)
        return observed_ps < last < edge_ps

    def any_low(self) -> bool:
        """True while any of the tracked resets is asserted."""
        return any(not int(rst.value) for rst in self.resets)

    async def _watch(self, rst) -> None:
        while True:
            await FallingEdge(rst)
            await ReadOnly()
            self.last_assert_ps = get_sim_time("ps")
            self.last_assert_of[id(rst)] = self.last_assert_ps
            self.assert_count += 1
            for fn in self._listeners:
                fn()
