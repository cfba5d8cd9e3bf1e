"""Fails when a consumer flop of the destination domain could capture a valid flag with a torn word."""

import cocotb
from cocotb.triggers import First, ReadOnly, RisingEdge, ValueChange
from cocotb.utils import get_sim_time


class TornWordChecker:
    """Watches a valid flag and its word as a consumer in the destination domain sees them.

    A consumer flop clocked by clk samples valid and data at its rising edges; a change of
    either between two edges can land in its setup window, where each bit takes the old or the
    new value on its own. The checker reports every change at a time other than a rising edge
    of clk that could give the consumer a valid flag with a word that was never presented whole:
    valid rising between edges, or the word changing while valid was high before or after the
    change. valid falling with the word held is allowed (the word is either taken whole or not
    at all). Changes while the consumer's own reset (consumer_rst_n) is low, or at its falling
    edge, are not reported: the consumer is reset with them. Only asynchronous events can cause
    such a change in a registered crossing, so the checker is meant for tests that reset the
    other domain at random instants.
    """

    def __init__(self, clk, valid, data, consumer_rst_n, name="destination"):
        self.clk = clk
        self.valid = valid
        self.data = data
        self.rst_n = consumer_rst_n
        self.name = name
        self.last_edge_ps = -1
        self.last_rst_fall_ps = -1
        self.changes_between_edges = 0
        self.errors = []

    def start(self) -> "TornWordChecker":
        cocotb.start_soon(self._edges())
        cocotb.start_soon(self._rst_edges())
        cocotb.start_soon(self._watch())
        return self

    async def _edges(self):
        while True:
            await RisingEdge(self.clk)
            self.last_edge_ps = int(get_sim_time("ps"))

    async def _rst_edges(self):
        while True:
            await ValueChange(self.rst_n)
            if not int(self.rst_n.value):
                self.last_rst_fall_ps = int(get_sim_time("ps"))

    async def _watch(self):
        await RisingEdge(self.clk)
        await ReadOnly()
        old_valid = int(self.valid.value)
        old_data = int(self.data.value)
        while True:
            await First(ValueChange(self.valid), ValueChange(self.data))
            t = int(get_sim_time("ps"))
            await ReadOnly()
            new_valid = int(self.valid.value)
            new_data = int(self.data.value)
            exempt = t in (self.last_edge_ps, self.last_rst_fall_ps) or not int(self.rst_n.value)
            if not exempt and (new_valid, new_data) != (old_valid, old_data):
                self.changes_between_edges += 1
                torn = (new_valid and not old_valid) or \
                    ((old_valid or new_valid) and new_data != old_data)
                if torn:
                    msg = f"{self.name}: at {t} ps, between edges of {self.clk._name} (last " \
                          f"edge {self.last_edge_ps} ps), valid {old_valid}->{new_valid} and " \
                          f"word 0x{old_data:x}->0x{new_data:x}: a consumer flop can capture " \
                          "the valid flag with a torn word"
                    self.errors.append(msg)
                    raise AssertionError(msg)
            old_valid = new_valid
            old_data = new_data
