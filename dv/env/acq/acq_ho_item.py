"""One event of a handover stand-in: a command answered ("A") or a first slot grant ("G")."""

from __future__ import annotations

import dataclasses

HO_DONE = 0
HO_REFUSED = 1
HO_CFG_ERROR = 2
HO_OTHER_LANE = 3
RESULT_NAMES = {HO_DONE: "done", HO_REFUSED: "refused", HO_CFG_ERROR: "done, ChanCfgError",
                HO_OTHER_LANE: "refused, channel of another lane"}


@dataclasses.dataclass
class AcqHoItem:
    kind: str                 # "A" answer, "G" grant
    lane: int
    cycle: int                # answer or grant cycle
    accept_cycle: int = -1    # handshake cycle of the command (answers)
    result: int = -1
    chan: int = -1
    cmd: dict | None = None   # host_cmd_t fields (answers)

    def __str__(self) -> str:
        if self.kind == "G":
            return f"first grant of channel {self.chan} (lane {self.lane}, cycle {self.cycle})"
        return (f"handover command to channel {self.chan} (lane {self.lane}, op "
                f"{self.cmd['op'] if self.cmd else '?'}) {RESULT_NAMES.get(self.result)} at cycle "
                f"{self.cycle}")
