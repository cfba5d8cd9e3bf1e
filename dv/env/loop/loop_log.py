"""Reader of the loop harness's transfer log (dv/tb/loop/acg_tb_loop.sv, loop_log.txt)."""

from __future__ import annotations

from pathlib import Path


class LoopLog:
    """Epochs taken (E: the lock_epoch_t, as epoch and lock dicts), updates taken (U) and records
    taken (R), each a list of dicts with the cycle, read incrementally from the log file."""

    def __init__(self, types, path="loop_log.txt"):
        self.types = types
        self.path = Path(path)
        self.offset = 0
        self.epochs = []
        self.updates = []
        self.records = []

    def update(self) -> None:
        if not self.path.exists():
            return
        with open(self.path) as f:
            f.seek(self.offset)
            data = f.read()
        end = data.rfind("\n") + 1
        self.offset += end
        for line in data[:end].splitlines():
            kind, *rest = line.split()
            cycle = int(rest[0])
            if kind == "E":
                ep, lk = self.types.lock_epoch_dict(int(rest[1], 16))
                self.epochs.append({"cycle": cycle, "epoch": ep, "lock": lk})
            elif kind == "U":
                self.updates.append({"cycle": cycle, "lane": int(rest[1]),
                                     "upd": self.types.upd_dict(int(rest[2], 16))})
            elif kind == "R":
                self.records.append({"cycle": cycle, "rec": self.types.rec_dict(int(rest[1], 16))})
            else:
                raise ValueError(f"loop log: unknown line {line!r}")
