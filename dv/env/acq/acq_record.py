"""One record the acquisition unit wrote on its map port: its beats and the cycles of its first
and last beat."""

from __future__ import annotations

import dataclasses

REC_CORR_MAP = 0x02
REC_JOB_DONE = 0x04


@dataclasses.dataclass
class AcqRecord:
    beats: list
    first_cycle: int
    last_cycle: int
    seq: int = 0  # position on the port since time 0

    @property
    def rec_type(self) -> int:
        return self.beats[0] & 0xFF

    @property
    def tag(self) -> int:
        return (self.beats[0] >> 8) & 0xFF

    @property
    def is_job(self) -> bool:
        return self.rec_type == REC_JOB_DONE

    @property
    def is_map(self) -> bool:
        return self.rec_type == REC_CORR_MAP

    def __str__(self) -> str:
        kind = {REC_CORR_MAP: "map", REC_JOB_DONE: "job-done"}.get(self.rec_type,
                                                                  f"type {self.rec_type:#x}")
        return f"{kind} record of tag {self.tag} ({len(self.beats)} beats, cycle {self.last_cycle})"
