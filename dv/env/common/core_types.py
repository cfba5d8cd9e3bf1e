"""The configuration-dependent packed structs of ACG_TYPEDEF_CORE (rtl/include/acg/acg_types.svh)
for one configuration: slot grant and done, host and channel-RAM commands, readback, loop
update and epoch output, with the channel-index width of the configuration."""

from __future__ import annotations

from env.lane.lane_structs import CHAN_CFG, CHAN_RDBACK, CHAN_SHADOW, CHAN_START, EPOCH_FLAGS
from env.common.packed_struct import PackedStruct


def _clog2(value: int) -> int:
    return max(1, (value - 1).bit_length())


class CoreTypes:
    """The configuration-dependent structs of ACG_TYPEDEF_CORE for one configuration."""

    def __init__(self, cfg: dict):
        self.cfg = cfg
        chan_w = _clog2(cfg["num_channels"])
        nf = cfg["num_fingers"]
        self.chan_width = chan_w
        self.slot_grant = PackedStruct("slot_grant_t", [
            ("chan", chan_w), ("first", 1), ("start_idx", 48), ("max_groups", 13),
        ])
        self.slot_done = PackedStruct("slot_done_t", [
            ("chan", chan_w), ("next_idx", 48), ("epoch_closed", 1), ("overrun", 1),
            ("cfg_error", 1),
        ])
        self.host_cmd = PackedStruct("host_cmd_t", [
            ("op", 4), ("chan", chan_w), ("cfg", CHAN_CFG), ("start", CHAN_START),
            ("shadow", CHAN_SHADOW),
        ])
        self.ram_cmd = PackedStruct("chan_ram_cmd_t", [
            ("op", 2), ("chan", chan_w), ("cfg", CHAN_CFG), ("start", CHAN_START),
            ("shadow", CHAN_SHADOW),
        ])
        self.readback = PackedStruct("readback_t", [
            ("state", 3), ("next_idx", 48), ("late_count", 32), ("ctx", CHAN_RDBACK),
        ])
        self.loop_upd = PackedStruct("loop_upd_t", [
            ("chan", chan_w), ("gen", 4), ("target_epoch", 32), ("code_rate", 32),
            ("carr_rate", 32, True),
        ])
        self.epoch_out = PackedStruct("epoch_out_t", [
            ("chan", chan_w), ("band", 1), ("gen", 4), ("epoch_idx", 32), ("start_idx", 48),
            ("end_idx", 48),
            ("flags", EPOCH_FLAGS), ("code_chip", 14), ("code_frac", 32), ("carr_phase", 32),
            ("carr_cycles", 32), ("code_rate", 32), ("carr_rate", 32),
            ("acc_i", 32, nf, True), ("acc_q", 32, nf, True),
        ])
