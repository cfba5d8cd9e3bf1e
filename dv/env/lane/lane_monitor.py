"""Passive monitor of the lane harness: grants, slot ends, epoch outputs, RAM commands and the
slot loads of the channel state RAM, each with its cycle, in simulation order."""

import cocotb
from pyuvm import ConfigDB, uvm_analysis_port, uvm_component

from env.lane.lane_counter_watch import watch_counter
from env.lane.lane_structs import EPOCH_FLAGS


class LaneMonitor(uvm_component):
    """grants, dones, epochs (epoch_out_t fields, flags also as the packed integer flags_word),
    loads ((cycle, global channel) of every slot load). Epoch outputs also go to epoch_ap."""

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "dut")
        self.types = ConfigDB().get(self, "", "types")
        self.epoch_ap = uvm_analysis_port("epoch_ap", self)
        self.clear()

    def clear(self):
        self.grants = []
        self.dones = []
        self.epochs = []
        self.loads = []

    async def run_phase(self):
        dut = self.dut
        cocotb.start_soon(watch_counter(dut.gr_count_o, self.on_grant))
        cocotb.start_soon(watch_counter(dut.sd_count_o, self.on_done))
        cocotb.start_soon(watch_counter(dut.eo_count_o, self.on_epoch))
        cocotb.start_soon(watch_counter(dut.ld_count_o, self.on_load))

    def on_grant(self):
        g = self.types.slot_grant.unpack(int(self.dut.gr_data_o.value))
        g["cycle"] = int(self.dut.gr_cycle_o.value)
        self.grants.append(g)

    def on_done(self):
        d = self.types.slot_done.unpack(int(self.dut.sd_data_o.value))
        d["cycle"] = int(self.dut.sd_cycle_o.value)
        self.dones.append(d)

    def on_epoch(self):
        e = self.types.epoch_out.unpack(int(self.dut.eo_data_o.value))
        e["cycle"] = int(self.dut.eo_cycle_o.value)
        e["flags_word"] = EPOCH_FLAGS.pack(e["flags"])
        self.epochs.append(e)
        self.epoch_ap.write(e)

    def on_load(self):
        self.loads.append((int(self.dut.ld_cycle_o.value), int(self.dut.ld_chan_o.value)))
