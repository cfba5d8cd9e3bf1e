"""Q-Channel controller agent: requests quiescence on QREQn and waits for the device's accept
or denial, then exits, following the handshake of the AMBA Low Power Interface Specification.
The protocol checker bound into the design checks both sides."""

from __future__ import annotations

import pyuvm
from cocotb.triggers import Edge, First, Timer


class QChannelAgent(pyuvm.uvm_component):
    """ConfigDB: "dut" (harness with qreq_ni, qaccept_no, qdeny_o, qactive_o)."""

    def build_phase(self):
        self.dut = pyuvm.ConfigDB().get(self, "", "dut")
        self.accepted = 0
        self.denied = 0

    def idle(self) -> None:
        """Q_RUN: QREQn high (call before reset release)."""
        self.dut.qreq_ni.value = 1

    async def _wait(self, cond, timeout_ns: float) -> bool:
        waited = Timer(timeout_ns, "ns")
        while not cond():
            fired = await First(Edge(self.dut.qaccept_no), Edge(self.dut.qdeny_o), waited)
            if fired is waited:
                return cond()
        return True

    async def request(self, timeout_ns: float) -> str:
        """Lower QREQn and wait for QACCEPTn low ("accepted") or QDENY high ("denied")."""
        self.dut.qreq_ni.value = 0
        ok = await self._wait(lambda: int(self.dut.qaccept_no.value) == 0
                              or int(self.dut.qdeny_o.value) == 1, timeout_ns)
        if not ok:
            raise AssertionError(f"Q-Channel: no answer to QREQn within {timeout_ns} ns")
        if int(self.dut.qdeny_o.value):
            self.denied += 1
            return "denied"
        self.accepted += 1
        return "accepted"

    async def release(self, timeout_ns: float) -> None:
        """Raise QREQn and wait for the device to return to Q_RUN."""
        self.dut.qreq_ni.value = 1
        ok = await self._wait(lambda: int(self.dut.qaccept_no.value) == 1
                              and int(self.dut.qdeny_o.value) == 0, timeout_ns)
        if not ok:
            raise AssertionError(f"Q-Channel: device not back in Q_RUN within {timeout_ns} ns")

    def active(self) -> bool:
        return bool(int(self.dut.qactive_o.value))
