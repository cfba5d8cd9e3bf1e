"""Map-sink agent: sets the harness sink's back-pressure (ready low in a percentage of the
cycles, from a seeded generator in the harness) and holds the passive map monitor."""

from __future__ import annotations

import pyuvm

from env.acq.acq_map_monitor import AcqMapMonitor


class AcqMapAgent(pyuvm.uvm_component):
    """ConfigDB: "dut", "seed"."""

    def build_phase(self):
        cdb = pyuvm.ConfigDB()
        self.dut = cdb.get(self, "", "dut")
        self.seed = cdb.get(self, "", "seed")
        self.monitor = AcqMapMonitor("monitor", self)

    def start_of_simulation_phase(self):
        self.dut.map_stall_pct_i.value = 0
        self.dut.chk_plant_valid_i.value = 0
        self.dut.map_seed_i.value = (self.seed * 2654435761) & 0xFFFF_FFFF or 1

    def set_stall(self, pct: int) -> None:
        self.dut.map_stall_pct_i.value = pct

    def stalls(self) -> int:
        return int(self.dut.map_stall_count_o.value)
