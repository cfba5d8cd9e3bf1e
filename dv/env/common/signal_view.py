"""Name view of a harness whose ports carry direction suffixes.

The harnesses follow the house port naming (``s_axil_awaddr_i``, ``s_axil_awready_o``), while
the cocotbext-axi bus classes look signals up by their plain AXI names (``s_axil_awaddr``).
``PortView(dut)`` presents every suffixed port under its plain name as well, so that
``AxiLiteBus.from_prefix(PortView(dut), "s_axil")`` finds the harness ports.
"""

SUFFIXES = ("_i", "_o", "_ni", "_no")


class PortView:
    """Attribute view of a cocotb handle that strips the direction suffix from port names."""

    def __init__(self, handle):
        self._handle = handle
        self._log = handle._log
        self._names = {}
        for name in dir(handle):
            for suffix in SUFFIXES:
                if name.endswith(suffix) and len(name) > len(suffix):
                    self._names.setdefault(name[: -len(suffix)], name)

    def __dir__(self):
        return sorted(set(self._names) | set(dir(self._handle)))

    def __getattr__(self, name):
        if name.startswith("__"):
            raise AttributeError(name)
        real = self._names.get(name, name)
        return getattr(self._handle, real)
