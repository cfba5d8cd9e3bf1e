"""A control item for the memory agent's driver, sent by the agent's sequences: a new
configuration (orderings, latencies, withholding, error rates), error bursts to plan, or a
channel's pause generator."""

from __future__ import annotations

from pyuvm import uvm_sequence_item


class AxiMemCtrlItem(uvm_sequence_item):
    """op "cfg": value is an AxiMemCfg; op "errors": value is a list of PlannedError or
    ErrorWindow; op "pause": channel and value (a generator of booleans, or None)."""

    def __init__(self, name="axi_mem_ctrl", op="cfg", value=None, channel=None):
        super().__init__(name)
        self.op = op
        self.value = value
        self.channel = channel

    def __str__(self):
        return f"{self.op} {self.channel or ''} {self.value}"
