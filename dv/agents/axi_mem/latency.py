"""A latency distribution of the memory agent in bus cycles: fixed, uniform, or uniform with a
long tail (a share of the draws from a second, longer range)."""

from __future__ import annotations

import dataclasses
import random


@dataclasses.dataclass(frozen=True)
class Latency:
    """Draws lo..hi cycles; with probability tail_prob from tail_lo..tail_hi instead."""

    lo: int = 0
    hi: int = 0
    tail_prob: float = 0.0
    tail_lo: int = 0
    tail_hi: int = 0

    def __post_init__(self):
        if not 0 <= self.lo <= self.hi:
            raise ValueError(f"latency range {self.lo}..{self.hi}")
        if self.tail_prob and not 0 <= self.tail_lo <= self.tail_hi:
            raise ValueError(f"latency tail {self.tail_lo}..{self.tail_hi}")

    @classmethod
    def fixed(cls, cycles: int) -> "Latency":
        return cls(cycles, cycles)

    def sample(self, rng: random.Random) -> int:
        if self.tail_prob and rng.random() < self.tail_prob:
            return rng.randint(self.tail_lo, self.tail_hi)
        return rng.randint(self.lo, self.hi)

    @property
    def longest(self) -> int:
        return max(self.hi, self.tail_hi if self.tail_prob else 0)

    def __str__(self) -> str:
        text = f"{self.lo}" if self.lo == self.hi else f"{self.lo}..{self.hi}"
        if self.tail_prob:
            text += f" ({100 * self.tail_prob:.0f} % {self.tail_lo}..{self.tail_hi})"
        return text
