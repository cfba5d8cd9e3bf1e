"""Handover agent: sets the rules of the harness's scheduler stand-ins (answer delays, channels
refused, channels whose START finds an illegal configuration), loads the channel states, and
monitors the stand-ins' logs (acq_ho_l<lane>.log), writing every answer and first grant to
analysis port `ap` (AcqHoItem) with the command decoded as host_cmd_t."""

from __future__ import annotations

import cocotb
import pyuvm
from cocotb.triggers import First, ValueChange

from env.acq.acq_ho_item import AcqHoItem
from env.common.core_types import CoreTypes

import acg_model.params as mp


class AcqHoAgent(pyuvm.uvm_component):
    """ConfigDB: "dut", "acg_cfg" (dict of acg_cfg_t fields)."""

    def build_phase(self):
        cdb = pyuvm.ConfigDB()
        self.dut = cdb.get(self, "", "dut")
        self.cfg = cdb.get(self, "", "acg_cfg")
        self.types = CoreTypes(self.cfg)
        self.ap = pyuvm.uvm_analysis_port("ap", self)
        self.num_lanes = self.cfg["num_lanes"]
        self.num_channels = self.cfg["num_channels"]
        self.items: list[AcqHoItem] = []
        self._fh = {}
        self._partial = {}
        self.state_toggle = 0
        self.states = [mp.CHAN_IDLE] * self.num_channels

    def start_of_simulation_phase(self):
        dut = self.dut
        dut.ho_ready_delay_i.value = 0
        dut.ho_answer_delay_i.value = 2
        dut.ho_grant_delay_i.value = 20
        dut.ho_refuse_i.value = 0
        dut.ho_cfg_error_i.value = 0
        dut.chan_state_load_i.value = 0
        dut.chan_state_set_i.value = 0

    async def run_phase(self):
        cocotb.start_soon(self._watch())

    # ---- Rules -----------------------------------------------------------------------------
    def set_delays(self, ready: int = 0, answer: int = 2, grant: int = 20) -> None:
        self.dut.ho_ready_delay_i.value = ready
        self.dut.ho_answer_delay_i.value = answer
        self.dut.ho_grant_delay_i.value = grant

    def set_refuse(self, chans) -> None:
        self.dut.ho_refuse_i.value = sum(1 << c for c in chans)

    def set_cfg_error(self, chans) -> None:
        self.dut.ho_cfg_error_i.value = sum(1 << c for c in chans)

    def load_states(self, states: dict) -> None:
        """Channel states (chan -> chan_state_e; others ChanIdle), loaded at the next edge."""
        self.states = [int(states.get(c, mp.CHAN_IDLE)) for c in range(self.num_channels)]
        self.dut.chan_state_set_i.value = sum(s << (3 * c) for c, s in enumerate(self.states))
        self.state_toggle ^= 1
        self.dut.chan_state_load_i.value = self.state_toggle

    def read_states(self) -> list[int]:
        raw = int(self.dut.chan_state_o.value)
        return [(raw >> (3 * c)) & 7 for c in range(self.num_channels)]

    def pool(self) -> int:
        return int(self.dut.ho_pool_o.value)

    # ---- Monitor ---------------------------------------------------------------------------
    def poll(self) -> None:
        for lane in range(self.num_lanes):
            if lane not in self._fh:
                try:
                    self._fh[lane] = open(f"acq_ho_l{lane}.log", "r")
                except FileNotFoundError:
                    continue
                self._partial[lane] = ""
            text = self._partial[lane] + self._fh[lane].read()
            lines = text.split("\n")
            self._partial[lane] = lines.pop()
            for line in lines:
                if line.strip():
                    self._line(lane, line.split())

    def _line(self, lane: int, fields: list[str]) -> None:
        if fields[0] == "G":
            item = AcqHoItem(kind="G", lane=lane, cycle=int(fields[1]), chan=int(fields[2]))
        else:
            cmd = self.types.host_cmd.unpack(int(fields[4], 16))
            item = AcqHoItem(kind="A", lane=lane, accept_cycle=int(fields[1]),
                             cycle=int(fields[2]), result=int(fields[3]), chan=cmd["chan"],
                             cmd=cmd)
        self.items.append(item)
        self.ap.write(item)

    async def _watch(self):
        dut = self.dut
        while True:
            await First(ValueChange(dut.ho_answer_count_o), ValueChange(dut.ho_grant_count_o))
            self.poll()
