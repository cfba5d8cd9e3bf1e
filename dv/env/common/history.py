"""Values of one quantity over time for the scheduler's EDF check (SchedEdfChecker): each
value holds from a cycle on, set in cycle order and read at any cycle."""

from __future__ import annotations

import bisect


class History:
    """Values of one quantity over time: (cycle from which it holds, value), in cycle order."""

    def __init__(self, initial=None):
        self.cycles = [-1]
        self.values = [initial]

    def set(self, cycle: int, value) -> None:
        if cycle < self.cycles[-1]:
            raise ValueError("history entries must come in cycle order")
        if cycle == self.cycles[-1]:
            self.values[-1] = value
        else:
            self.cycles.append(cycle)
            self.values.append(value)

    def at(self, cycle: int):
        return self.values[bisect.bisect_right(self.cycles, cycle) - 1]
