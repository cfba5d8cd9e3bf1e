"""Sequence of the lock unit's epoch driver: a list of epochs (epoch_out_t dicts) sent in the
order given, for example the epochs of several channels interleaved as their lanes close
them."""

from __future__ import annotations

import pyuvm

from env.lock.lock_epoch_item import LockEpochItem


class LockEpochSeq(pyuvm.uvm_sequence):
    def __init__(self, name="epochs", epochs=()):
        super().__init__(name)
        self.epochs = list(epochs)

    async def body(self):
        for ep in self.epochs:
            item = LockEpochItem("epoch", ep)
            await self.start_item(item)
            await self.finish_item(item)


def interleave(*streams):
    """One list of the epochs of several channels, one epoch of each in turn (streams of
    different lengths: the longer ones continue alone)."""
    out = []
    longest = max((len(s) for s in streams), default=0)
    for k in range(longest):
        for s in streams:
            if k < len(s):
                out.append(s[k])
    return out
