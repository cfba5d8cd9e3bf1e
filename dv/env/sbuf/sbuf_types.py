"""Bit layouts of the sample buffer's ports as flat integers (acg/acg_types.svh): read request
{start_idx, num_groups, tag}, read response {group, status, tag, last}, band status
{running, wr_idx}. Packed structs put the first field in the most significant bits; a group
holds sample 0 in its low bits, each sample {i, q} with Q low."""

from __future__ import annotations

import dataclasses

IDX_BITS = 48
GROUPS_BITS = 13   # SlotGroupsWidth
TAG_BITS = 2
REQ_BITS = IDX_BITS + GROUPS_BITS + TAG_BITS


def pack_req(start_idx: int, num_groups: int, tag: int) -> int:
    if not 1 <= num_groups <= 4096:
        raise ValueError("a burst has 1 .. 4096 groups (SlotGroupsMax)")
    return (start_idx << (GROUPS_BITS + TAG_BITS)) | (num_groups << TAG_BITS) | tag


def rsp_bits(comp_bits: int, lane_samples: int) -> int:
    return 2 * comp_bits * lane_samples + 2 + TAG_BITS + 1


def to_signed(value: int, bits: int) -> int:
    return value - (1 << bits) if value >> (bits - 1) else value


@dataclasses.dataclass
class ReadRsp:
    i: list
    q: list
    status: int
    tag: int
    last: bool

    @classmethod
    def decode(cls, value: int, comp_bits: int, lane_samples: int) -> "ReadRsp":
        last = bool(value & 1)
        tag = (value >> 1) & ((1 << TAG_BITS) - 1)
        status = (value >> (1 + TAG_BITS)) & 0b11
        group = value >> (3 + TAG_BITS)
        mask = (1 << comp_bits) - 1
        i, q = [], []
        for k in range(lane_samples):
            sample = (group >> (2 * comp_bits * k)) & ((1 << (2 * comp_bits)) - 1)
            q.append(to_signed(sample & mask, comp_bits))
            i.append(to_signed(sample >> comp_bits, comp_bits))
        return cls(i, q, status, tag, last)


def decode_status(value: int) -> tuple[bool, int]:
    """(running, wr_idx) of band_status_t."""
    return bool(value >> IDX_BITS & 1), value & ((1 << IDX_BITS) - 1)
