"""Read-only probe of the correlator lanes' slot interfaces at the top level (interfaces page,
"Correlator lane": slot_grant, slot_done, busy_o of u_dut.gen_lane[l].u_lane). Armed for a
channel, it samples every lane at each falling core-clock edge (so that an event is stamped
with the cycle it took place in) until that channel's first slot after the arming, a grant
with ``first`` set, has been answered by its slot_done; meanwhile it counts each lane's busy
cycles. It drives nothing.

From the slot it bounds the cycle of the channel's first prompt accumulation with the lane
page's pipeline figures ("Parameters and ports", "Pipeline"): one group enters stage F per
cycle, stage A (accumulation) is the seventh stage (F, C1, C2, W, P, M, A), the write-back
follows seven cycles after a group entered stage F and slot_done one cycle after that. The
slot's last group therefore entered stage F at slot_done - 8, its first group at the latest
n - 1 cycles before (n whole groups between the grant's start index and the slot's next
index), and that first group was accumulated 6 cycles after it entered stage F."""

from __future__ import annotations

import dataclasses

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge
from cocotb.utils import get_sim_time

from env.common.core_types import CoreTypes

SD_AFTER_F = 8      # slot_done after the slot's last group entered stage F
A_AFTER_F = 6       # stage A after stage F


@dataclasses.dataclass
class FirstSlot:
    chan: int
    armed: int
    grant_cycle: int | None = None
    start_idx: int | None = None
    max_groups: int | None = None
    done_cycle: int | None = None
    next_idx: int | None = None
    busy: list = dataclasses.field(default_factory=list)  # busy cycles per lane
    cycles: int = 0                                       # cycles sampled

    def complete(self) -> bool:
        return self.done_cycle is not None

    def accumulation_bound(self, lane_samples: int) -> int:
        """Latest cycle of the first prompt accumulation of the slot."""
        whole = max(1, (self.next_idx - self.start_idx) // lane_samples)
        return self.done_cycle - SD_AFTER_F - (whole - 1) + A_AFTER_F


class TopSlotProbe(pyuvm.uvm_component):
    """ConfigDB: "dut", "tb_cfg"."""

    def build_phase(self):
        cdb = pyuvm.ConfigDB()
        self.dut = cdb.get(self, "", "dut")
        self.tb_cfg = cdb.get(self, "", "tb_cfg")
        cfg = self.tb_cfg.cfg
        self.nl = cfg["num_lanes"]
        self.lane_samples = cfg["lane_samples"]
        self.types = CoreTypes(cfg)
        self.armed: dict[int, FirstSlot] = {}
        self.results: list[FirstSlot] = []
        self.running = False

    def cycle(self) -> int:
        return int(get_sim_time("ps")) // self.tb_cfg.core_ps

    def arm(self, chan: int) -> None:
        """Watch for the channel's next first slot."""
        self.armed[chan] = FirstSlot(chan, self.cycle(), busy=[0] * self.nl)
        if not self.running:
            self.running = True
            cocotb.start_soon(self._sample())

    def result(self, chan: int) -> FirstSlot | None:
        for slot in reversed(self.results):
            if slot.chan == chan:
                return slot
        return None

    async def _sample(self) -> None:
        lanes = [self.dut.u_dut.gen_lane[lane].u_lane for lane in range(self.nl)]
        clk = self.dut.clk_core_o
        while self.armed:
            await FallingEdge(clk)
            now = self.cycle()
            for lane, u in enumerate(lanes):
                busy = int(u.busy_o.value)
                grant = int(u.slot_grant_valid_i.value) and int(u.slot_grant_ready_o.value)
                done = int(u.slot_done_valid_o.value)
                for slot in self.armed.values():
                    slot.busy[lane] += busy
                if grant:
                    g = self.types.slot_grant.unpack(int(u.slot_grant_i.value))
                    slot = self.armed.get(int(g["chan"]))
                    if slot is not None and slot.grant_cycle is None and int(g["first"]):
                        slot.grant_cycle = now
                        slot.start_idx = int(g["start_idx"])
                        slot.max_groups = int(g["max_groups"])
                if done:
                    d = self.types.slot_done.unpack(int(u.slot_done_o.value))
                    slot = self.armed.get(int(d["chan"]))
                    if slot is not None and slot.grant_cycle is not None:
                        slot.done_cycle = now
                        slot.next_idx = int(d["next_idx"])
            for slot in self.armed.values():
                slot.cycles += 1
            for chan in [c for c, s in self.armed.items() if s.complete()]:
                self.results.append(self.armed.pop(chan))
        self.running = False
