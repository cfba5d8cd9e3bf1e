"""Passive monitor of the scheduler harness: grants, slot ends, RAM commands, states, writers."""

import cocotb
from pyuvm import ConfigDB, uvm_analysis_port, uvm_component

from env.lane.lane_counter_watch import watch_counter


class SchedMonitor(uvm_component):
    """Records every transfer the harness counts, with its cycle, in simulation order.

    grants:  dicts of slot_grant_t fields plus cycle (taken), offer (first offered) and wr
             (write index of each band when offered)
    dones:   slot_done_t fields plus cycle
    ram:     chan_ram_cmd_t fields plus cycle
    states:  (cycle, [chan_state_e per local channel]) at every change
    wr:      per band, (cycle, write index) at every change
    overruns, cfg_errors: cycles of the events
    parked:  (cycle, parked_o) at every change
    Grants and slot ends are also written to the analysis ports grant_ap and done_ap.
    """

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "dut")
        self.types = ConfigDB().get(self, "", "types")
        self.cfg = ConfigDB().get(self, "", "cfg")
        self.grant_ap = uvm_analysis_port("grant_ap", self)
        self.done_ap = uvm_analysis_port("done_ap", self)
        self.clear()

    def clear(self):
        self.grants = []
        self.dones = []
        self.ram = []
        self.states = []
        self.wr = [[] for _ in range(self.cfg["num_bands"])]
        self.overruns = []
        self.cfg_errors = []
        self.parked = []

    def num_local(self):
        return self.cfg["num_channels"] // self.cfg["num_lanes"]

    def state_list(self):
        raw = int(self.dut.chan_state_o.value)
        return [(raw >> (3 * k)) & 7 for k in range(self.num_local())]

    async def run_phase(self):
        for coro in (self.watch_grants(), self.watch_dones(), self.watch_ram(),
                     self.watch_states(), self.watch_events(), self.watch_parked()):
            cocotb.start_soon(coro)
        for band in range(self.cfg["num_bands"]):
            cocotb.start_soon(self.watch_wr(band))

    def in_run(self):
        """Out of reset: values seen before are the random initial state."""
        rst = self.dut.rst_ni.value
        return rst.is_resolvable and int(rst) == 1

    def cycle(self):
        return int(self.dut.cycle_o.value)

    async def watch_counter(self, counter, handler):
        await watch_counter(counter, handler)

    async def watch_grants(self):
        dut = self.dut
        nb = self.cfg["num_bands"]

        def grant():
            g = self.types.slot_grant.unpack(int(dut.gr_data_o.value))
            g["cycle"] = int(dut.gr_cycle_o.value)
            g["offer"] = int(dut.gr_offer_cycle_o.value)
            raw = int(dut.gr_wr_idx_o.value)
            g["wr"] = [(raw >> (48 * b)) & ((1 << 48) - 1) for b in range(nb)]
            self.grants.append(g)
            self.grant_ap.write(g)

        await self.watch_counter(dut.gr_count_o, grant)

    async def watch_dones(self):
        dut = self.dut

        def done():
            d = self.types.slot_done.unpack(int(dut.sd_data_o.value))
            d["cycle"] = int(dut.sd_cycle_o.value)
            self.dones.append(d)
            self.done_ap.write(d)

        await self.watch_counter(dut.sd_count_o, done)

    async def watch_ram(self):
        dut = self.dut

        def ram():
            r = self.types.ram_cmd.unpack(int(dut.ram_data_o.value))
            r["cycle"] = int(dut.ram_cycle_o.value)
            self.ram.append(r)

        await self.watch_counter(dut.ram_count_o, ram)

    async def watch_states(self):
        while True:
            await self.dut.chan_state_o.value_change
            if self.in_run():
                self.states.append((self.cycle(), self.state_list()))

    async def watch_events(self):
        dut = self.dut
        cocotb.start_soon(self.watch_counter(dut.overrun_events_o,
                                             lambda: self.overruns.append(self.cycle())))
        cocotb.start_soon(self.watch_counter(dut.cfg_error_events_o,
                                             lambda: self.cfg_errors.append(self.cycle())))

    async def watch_parked(self):
        while True:
            await self.dut.parked_o.value_change
            if self.in_run() and self.dut.parked_o.value.is_resolvable:
                self.parked.append((self.cycle(), int(self.dut.parked_o.value)))

    async def watch_wr(self, band):
        dut = self.dut
        mask = (1 << 48) - 1
        while True:
            await dut.wr_idx_o.value_change
            if not dut.wr_idx_o.value.is_resolvable or not self.in_run():
                continue
            value = (int(dut.wr_idx_o.value) >> (48 * band)) & mask
            if not self.wr[band] or self.wr[band][-1][1] != value:
                self.wr[band].append((self.cycle(), value))
