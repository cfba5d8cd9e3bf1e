"""Packed-struct layouts of the tracking-loop engine's interfaces (acg_types.svh, acg_pkg.sv):
epoch_out_t and loop_upd_t from the correlation path, epoch_rec_in_t and the register bus."""

from __future__ import annotations

from env.core_types import CoreTypes
from env.lane_structs import EPOCH_FLAGS
from env.packed_struct import PackedStruct

REG_REQ = PackedStruct("reg_req_t", [("addr", 20), ("write", 1), ("wdata", 32), ("wstrb", 4)])
REG_RSP = PackedStruct("reg_rsp_t", [("rdata", 32), ("error", 1)])

MASK32 = (1 << 32) - 1
LOCK_INFO_BITS = 76  # acg_pkg::lock_info_t, one flat field here (the lock unit's results)


class LoopTypes(CoreTypes):
    """CoreTypes plus the epoch record input of record assembly."""

    def __init__(self, cfg: dict):
        super().__init__(cfg)
        self.epoch_rec_in = PackedStruct("epoch_rec_in_t", [
            ("epoch", self.epoch_out), ("band", 1), ("pll_disc", 32), ("fll_disc", 32),
            ("dll_disc", 32), ("lock", LOCK_INFO_BITS),
        ])

    def epoch_word(self, epoch: dict) -> int:
        """Flat epoch_out_t of a model-style epoch dict (flags as the packed word)."""
        values = {k: epoch[k] for k in self.epoch_out.names if k in epoch}
        return self.epoch_out.pack(values)

    def epoch_dict(self, word: int) -> dict:
        """A model-style epoch dict (flags packed, rates as unsigned words) of a flat value."""
        ep = self.epoch_out.unpack(word)
        ep["flags"] = EPOCH_FLAGS.pack(ep["flags"])
        return ep

    def upd_dict(self, word: int) -> dict:
        upd = self.loop_upd.unpack(word)
        upd["carr_rate"] &= MASK32
        return upd

    def rec_dict(self, word: int) -> dict:
        rec = self.epoch_rec_in.unpack(word)
        rec["epoch"]["flags"] = EPOCH_FLAGS.pack(rec["epoch"]["flags"])
        return rec
