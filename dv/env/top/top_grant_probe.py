"""Read-only probe of the lanes' slot ports at the top level (interfaces page, "Correlator
lane": slot_grant valid/ready and slot_done of u_dut.gen_lane[l].u_lane): every grant the
scheduler offers, stamped with the cycle it is first offered, and every slot end. It wakes on
changes of those ports only and samples at the next falling core-clock edge, so an event is
stamped with the cycle it is present in (as TopCmdProbe stamps commands). It drives nothing.

grants: GrantEvent(offer, lane, chan, first, start_idx, max_groups) in offer order;
dones:  DoneEvent(cycle, lane, chan, next_idx, epoch_closed)."""

from __future__ import annotations

import dataclasses

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge, First, ValueChange
from cocotb.utils import get_sim_time

from env.common.core_types import CoreTypes


@dataclasses.dataclass
class GrantEvent:
    offer: int
    lane: int
    chan: int
    first: int
    start_idx: int
    max_groups: int


@dataclasses.dataclass
class DoneEvent:
    cycle: int
    lane: int
    chan: int
    next_idx: int
    epoch_closed: int


class TopGrantProbe(pyuvm.uvm_component):
    """ConfigDB: "dut", "tb_cfg"."""

    def build_phase(self):
        cdb = pyuvm.ConfigDB()
        self.dut = cdb.get(self, "", "dut")
        self.tb_cfg = cdb.get(self, "", "tb_cfg")
        cfg = self.tb_cfg.cfg
        self.types = CoreTypes(cfg)
        self.nl = cfg["num_lanes"]
        self.grants: list[GrantEvent] = []
        self.dones: list[DoneEvent] = []

    def cycle(self) -> int:
        return int(get_sim_time("ps")) // self.tb_cfg.core_ps

    async def run_phase(self):
        for lane in range(self.nl):
            cocotb.start_soon(self._lane(lane))

    async def _lane(self, lane: int) -> None:
        u = self.dut.u_dut.gen_lane[lane].u_lane
        clk = self.dut.clk_core_o
        offered = None
        while True:
            await First(ValueChange(u.slot_grant_valid_i), ValueChange(u.slot_grant_i),
                        ValueChange(u.slot_done_valid_o), ValueChange(u.slot_done_o))
            await FallingEdge(clk)
            if int(u.slot_grant_valid_i.value):
                raw = int(u.slot_grant_i.value)
                # A grant register holds its grant until taken; the next grant differs from
                # it (another channel, or the same channel's next start index).
                if raw != offered:
                    offered = raw
                    g = self.types.slot_grant.unpack(raw)
                    self.grants.append(GrantEvent(self.cycle(), lane, int(g["chan"]),
                                                  int(g["first"]), int(g["start_idx"]),
                                                  int(g["max_groups"])))
            else:
                offered = None
            if int(u.slot_done_valid_o.value):
                d = self.types.slot_done.unpack(int(u.slot_done_o.value))
                self.dones.append(DoneEvent(self.cycle(), lane, int(d["chan"]),
                                            int(d["next_idx"]), int(d["epoch_closed"])))

    # ---- Queries ---------------------------------------------------------------------------
    def of(self, chan: int, after: int = 0) -> list[GrantEvent]:
        return [g for g in self.grants if g.chan == chan and g.offer >= after]

    def ends(self, chan: int, after: int = 0) -> list[DoneEvent]:
        return [d for d in self.dones if d.chan == chan and d.cycle >= after]
