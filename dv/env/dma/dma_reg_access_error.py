"""The error of a register access of the results-DMA tests (DmaRegPort, the harness's
core-clock register port) that answered differently from what the test expects."""

from __future__ import annotations


class RegAccessError(AssertionError):
    """A register access answered differently from what the test expects."""
