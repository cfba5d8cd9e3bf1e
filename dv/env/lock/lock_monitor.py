"""Passive monitor of the lock unit's harness: reads the transfer log the harness writes
(lock_log.txt: E epoch taken, O output taken, V lock-change event, X reset released; each line
with its cycle) and writes every transfer to its analysis port as a dict:

  epoch_ap   {"cycle", "lane", "epoch"}       an epoch the unit took from a lane
  out_ap     {"cycle", "epoch", "lock"}       an output the loop-engine side took
  evt_ap     {"cycle"}                        an evt_lock_o pulse
  reset_ap   {"cycle"}                        the first cycle after a reset was released

The log is read by poll() (the test calls it when it checks) and in the background every
poll_cycles cycles."""

from __future__ import annotations

from pathlib import Path

import cocotb
import pyuvm
from cocotb.triggers import Timer

LOG_NAME = "lock_log.txt"


class LockMonitor(pyuvm.uvm_component):
    """ConfigDB: "dut", "types" (env.lock.lock_structs.LockTypes), "period_ps"."""

    poll_cycles = 2000

    def build_phase(self):
        self.dut = pyuvm.ConfigDB().get(self, "", "dut")
        self.types = pyuvm.ConfigDB().get(self, "", "types")
        self.period_ps = pyuvm.ConfigDB().get(self, "", "period_ps")
        self.epoch_ap = pyuvm.uvm_analysis_port("epoch_ap", self)
        self.out_ap = pyuvm.uvm_analysis_port("out_ap", self)
        self.evt_ap = pyuvm.uvm_analysis_port("evt_ap", self)
        self.reset_ap = pyuvm.uvm_analysis_port("reset_ap", self)
        self.path = Path(LOG_NAME)
        self.offset = 0
        self.counts = {"E": 0, "O": 0, "V": 0, "X": 0}

    async def run_phase(self):
        cocotb.start_soon(self._background())

    async def _background(self):
        while True:
            await Timer(self.poll_cycles * self.period_ps, "ps")
            self.poll()

    def poll(self) -> None:
        """Publish every complete line logged since the last call."""
        if not self.path.exists():
            return
        with open(self.path) as f:
            f.seek(self.offset)
            data = f.read()
        end = data.rfind("\n") + 1
        self.offset += end
        for line in data[:end].splitlines():
            kind, *rest = line.split()
            cycle = int(rest[0])
            if kind == "E":
                self.epoch_ap.write({"cycle": cycle, "lane": int(rest[1]),
                                     "epoch": self.types.epoch_dict(int(rest[2], 16))})
            elif kind == "O":
                out = self.types.out_dict(int(rest[1], 16))
                self.out_ap.write({"cycle": cycle, "epoch": out["epoch"], "lock": out["lock"]})
            elif kind == "V":
                self.evt_ap.write({"cycle": cycle})
            elif kind == "X":
                self.reset_ap.write({"cycle": cycle})
            else:
                raise ValueError(f"lock log: unknown line {line!r}")
            self.counts[kind] += 1
