"""Passive monitor of the acquisition unit's map port: reads the beats the harness's map sink
logged (acq_map.log: "<cycle> <last> <data>", flushed at every record's last beat) each time
the harness's record count changes, assembles records and writes each to analysis port `ap`
(AcqRecord). Beats of a record cut by a reset of the unit are dropped and counted."""

from __future__ import annotations

import pyuvm
import cocotb
from cocotb.triggers import ValueChange

from env.acq.acq_record import AcqRecord

LOG_NAME = "acq_map.log"


class AcqMapMonitor(pyuvm.uvm_component):
    """ConfigDB: "dut"."""

    def build_phase(self):
        self.dut = pyuvm.ConfigDB().get(self, "", "dut")
        self.ap = pyuvm.uvm_analysis_port("ap", self)
        self.records: list[AcqRecord] = []
        self.cut_records = 0
        self._open: list[tuple[int, int]] = []  # (cycle, data) of the record being assembled
        self._partial = ""
        self._fh = None
        self._reset_cycles: list[int] = []

    async def run_phase(self):
        cocotb.start_soon(self._watch())

    def note_reset(self, cycle: int) -> None:
        """The unit was reset at this harness cycle: a record still open before it is cut."""
        self._reset_cycles.append(cycle)

    def poll(self) -> None:
        """Read every complete line logged so far."""
        if self._fh is None:
            try:
                self._fh = open(LOG_NAME, "r")
            except FileNotFoundError:
                return
        text = self._partial + self._fh.read()
        lines = text.split("\n")
        self._partial = lines.pop()
        for line in lines:
            if line.strip():
                cycle, last, data = line.split()
                self._beat(int(cycle), int(last), int(data, 16))

    def _beat(self, cycle: int, last: int, data: int) -> None:
        if self._open and any(self._open[-1][0] < r <= cycle for r in self._reset_cycles):
            self.cut_records += 1
            self._open = []
        self._open.append((cycle, data))
        if last:
            rec = AcqRecord(beats=[d for _, d in self._open], first_cycle=self._open[0][0],
                            last_cycle=cycle, seq=len(self.records))
            self._open = []
            self.records.append(rec)
            self.ap.write(rec)

    async def _watch(self):
        while True:
            await ValueChange(self.dut.map_rec_count_o)
            self.poll()
