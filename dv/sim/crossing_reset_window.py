"""The window in which the other side of a crossing still goes on after a one-sided reset."""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge


class CrossingResetWindow:
    """Applies the reset-crossing rule of the common cells page to a scoreboard and a monitor.

    A reset of one side reaches the other side through the clear handshake: the other side
    learns of it Stages to Stages + 1 of its own clock edges after the assertion and goes on as
    before until then. So after a source reset the destination may still deliver, at its first
    Stages + 1 edges after the assertion, words that were accepted before it, and after a
    destination reset the source may still accept words at its first Stages + 1 edges, which
    the clear then drops. The scoreboard's expected words are dropped at the other side's
    (Stages + 1)-th edge after the assertion, after the transfers of that edge were committed;
    an earlier word delivered later is an error. A destination valid may fall without a
    handshake only at the Stages-th or (Stages + 1)-th destination edge after a source reset
    assertion (drop_allowed), or while the destination's own reset is low (the monitor).
    """

    def __init__(self, src_if, dst_if, stages, flush):
        self.src_if = src_if
        self.dst_if = dst_if
        self.stages = stages
        self.flush = flush
        # Destination edges counted since each source reset assertion still in its window.
        self._dst_counts = []

    def start(self) -> "CrossingResetWindow":
        cocotb.start_soon(self._watch(self.src_if.rst_n, self.dst_if.clk, True))
        cocotb.start_soon(self._watch(self.dst_if.rst_n, self.src_if.clk, False))
        return self

    def drop_allowed(self) -> bool:
        """True at the destination edges where a source reset may reach the outputs."""
        return any(self.stages <= edges[0] <= self.stages + 1 for edges in self._dst_counts)

    async def _watch(self, rst_n, other_clk, from_source):
        while True:
            await FallingEdge(rst_n)
            cocotb.start_soon(self._window(other_clk, from_source))

    async def _window(self, other_clk, from_source):
        edges = [0]
        if from_source:
            self._dst_counts.append(edges)
        while edges[0] < self.stages + 1:
            await RisingEdge(other_clk)
            edges[0] += 1
            await ReadOnly()
        self.flush()
        await RisingEdge(other_clk)
        if from_source:
            self._dst_counts.remove(edges)
