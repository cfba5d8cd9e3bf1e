"""Sequence item of the lock unit's epoch driver: one channel's closed epoch (epoch_out_t
fields as a model-style dict, flags packed)."""

from __future__ import annotations

import pyuvm


class LockEpochItem(pyuvm.uvm_sequence_item):
    def __init__(self, name="epoch", epoch=None):
        super().__init__(name)
        self.epoch = dict(epoch or {})

    def __str__(self):
        ep = self.epoch
        return f"channel {ep.get('chan')} gen {ep.get('gen')} epoch {ep.get('epoch_idx')}"
