"""Packed-struct layouts of the tracking-loop engine's interfaces (acg_types.svh, acg_pkg.sv):
lock_epoch_t in (the epoch_out_t of a lane with the lock unit's lock_info_t), loop_upd_t and
epoch_rec_in_t out, and the register bus."""

from __future__ import annotations

from env.common.core_types import CoreTypes
from env.lane.lane_structs import EPOCH_FLAGS
from env.common.packed_struct import PackedStruct

REG_REQ = PackedStruct("reg_req_t", [("addr", 20), ("write", 1), ("wdata", 32), ("wstrb", 4)])
REG_RSP = PackedStruct("reg_rsp_t", [("rdata", 32), ("error", 1)])

MASK32 = (1 << 32) - 1

# acg_pkg::lock_info_t with its status (lock_status_t) as the lock byte and every field as its
# bit pattern (the reference model's convention).
LOCK_INFO_LOOP = PackedStruct("lock_info_t", [
    ("status", 8), ("cn0", 16), ("sym_end", 1), ("sym_valid", 1), ("sym_bit", 1),
    ("sym_soft", 16), ("fll_corr", 1), ("carr_corr", 32),
])
LOCK_INFO_BITS = LOCK_INFO_LOOP.width


class LoopTypes(CoreTypes):
    """CoreTypes plus the engine's input lock_epoch_t and record assembly's epoch_rec_in_t."""

    def __init__(self, cfg: dict):
        super().__init__(cfg)
        self.lock_epoch = PackedStruct("lock_epoch_t", [("epoch", self.epoch_out),
                                                        ("lock", LOCK_INFO_LOOP)])
        self.epoch_rec_in = PackedStruct("epoch_rec_in_t", [
            ("epoch", self.epoch_out), ("band", 1), ("pll_disc", 32), ("fll_disc", 32),
            ("dll_disc", 32), ("lock", LOCK_INFO_LOOP),
        ])

    def epoch_word(self, epoch: dict) -> int:
        """Flat epoch_out_t of a model-style epoch dict (flags as the packed word)."""
        values = {k: epoch[k] for k in self.epoch_out.names if k in epoch}
        return self.epoch_out.pack(values)

    def lock_epoch_word(self, epoch: dict, lock: dict) -> int:
        """Flat lock_epoch_t of a model-style epoch and lock_info_t dict."""
        return (self.epoch_word(epoch) << LOCK_INFO_BITS) | LOCK_INFO_LOOP.pack(lock)

    def epoch_dict(self, word: int) -> dict:
        """A model-style epoch dict (flags packed, rates as unsigned words) of a flat value."""
        ep = self.epoch_out.unpack(word)
        ep["flags"] = EPOCH_FLAGS.pack(ep["flags"])
        return ep

    def lock_epoch_dict(self, word: int) -> tuple[dict, dict]:
        """(epoch, lock) dicts of a flat lock_epoch_t."""
        lock = LOCK_INFO_LOOP.unpack(word & ((1 << LOCK_INFO_BITS) - 1))
        return self.epoch_dict(word >> LOCK_INFO_BITS), lock

    def upd_dict(self, word: int) -> dict:
        upd = self.loop_upd.unpack(word)
        upd["carr_rate"] &= MASK32
        return upd

    def rec_dict(self, word: int) -> dict:
        rec = self.epoch_rec_in.unpack(word)
        rec["epoch"]["flags"] = EPOCH_FLAGS.pack(rec["epoch"]["flags"])
        return rec
