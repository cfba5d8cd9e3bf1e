"""Packed-struct layouts of the lock unit's interfaces (acg_pkg.sv, acg_types.svh): epoch_out_t
from the lanes, lock_status_t and lock_info_t, lock_epoch_t to the loop engine, and the
register bus."""

from __future__ import annotations

from env.lane.lane_structs import EPOCH_FLAGS
from env.loop.loop_structs import REG_REQ, REG_RSP, LoopTypes  # noqa: F401
from env.common.packed_struct import PackedStruct

LOCK_STATUS = PackedStruct("lock_status_t", [
    ("reserved", 2), ("false_lock", 1), ("bit_sync", 1), ("cn0_valid", 1), ("code_lock", 1),
    ("pess_lock", 1), ("opt_lock", 1),
])
STATUS_BITS = ("opt_lock", "pess_lock", "code_lock", "cn0_valid", "bit_sync", "false_lock")

LOCK_INFO = PackedStruct("lock_info_t", [
    ("status", LOCK_STATUS), ("cn0", 16), ("sym_end", 1), ("sym_valid", 1), ("sym_bit", 1),
    ("sym_soft", 16, True), ("fll_corr", 1), ("carr_corr", 32, True),
])
INFO_FIELDS = ("status", "cn0", "sym_end", "sym_valid", "sym_bit", "sym_soft", "fll_corr",
               "carr_corr")


def status_word(status: dict) -> int:
    """The lock byte of a lock_status_t dict (bit 0 optimistic lock .. bit 5 false lock)."""
    return LOCK_STATUS.pack(status)


def status_dict(word: int) -> dict:
    return LOCK_STATUS.unpack(word)


class LockTypes(LoopTypes):
    """The loop engine's types (epoch_out_t packing and unpacking among them) plus the lock
    unit's output lock_epoch_t."""

    def __init__(self, cfg: dict):
        super().__init__(cfg)
        self.lock_epoch = PackedStruct("lock_epoch_t", [("epoch", self.epoch_out),
                                                        ("lock", LOCK_INFO)])

    def out_dict(self, word: int) -> dict:
        """{epoch, lock} of a flat lock_epoch_t; lock.status as the packed lock byte."""
        out = self.lock_epoch.unpack(word)
        out["epoch"]["flags"] = EPOCH_FLAGS.pack(out["epoch"]["flags"])
        out["lock"]["status"] = LOCK_STATUS.pack(out["lock"]["status"])
        return out
