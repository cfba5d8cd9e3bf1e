"""The error of an AXI4-Lite register access of the register-bus agent (agents.axil) that
answered with a response other than the one expected (OKAY, or SLVERR where the caller expects
it), or of a poll that timed out."""

from __future__ import annotations


class RegAccessError(AssertionError):
    """A register access answered with an unexpected response."""
