"""The exception that SysMem's hooks raise inside cocotbext-axi's AxiRam when an access
falls in an error window: AxiRam then answers it with SLVERR (SysMem turns that into DECERR
where the window asks for it)."""

from __future__ import annotations


class _Injected(Exception):
    """Raised inside the memory model to make cocotbext-axi answer SLVERR."""
