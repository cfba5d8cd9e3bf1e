"""Pause generators of the results-DMA tests' memory (the memory itself is the AXI4 memory
agent, agents/axi_mem/), kept here for the tests that import them from this module."""

from agents.axi_mem.pauses import pause_bursty, pause_random  # noqa: F401

RESP_NAMES = {0: "OKAY", 1: "EXOKAY", 2: "SLVERR", 3: "DECERR"}
