"""Collector of the epoch records the ring host reads at the top level, for tests that check
records by their fields rather than against the model (the capacity test on noise): every
(ring index, bytes) from EpochRingHost is unpacked and kept per channel in arrival order."""

from __future__ import annotations

import pyuvm
from cocotb.utils import get_sim_time

import acg_model


class RecordCollector(pyuvm.uvm_subscriber):
    """ConfigDB: "dma_cfg". records[chan] is a list of (arrival time in ns, record fields);
    other_types counts records that are not epoch records."""

    def build_phase(self):
        self.cfg = pyuvm.ConfigDB().get(self, "", "dma_cfg")
        self.records: dict[int, list] = {}
        self.other_types = 0
        self.count = 0

    def write(self, item):
        _index, data = item
        fields = acg_model.unpack_epoch_record(data, self.cfg["num_fingers"])
        self.count += 1
        if fields["type"] != 0x01:
            self.other_types += 1
            return
        self.records.setdefault(fields["chan"], []).append((get_sim_time("ns"), fields))
