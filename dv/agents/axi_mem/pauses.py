"""Pause generators of the memory agent's channels (one boolean per bus cycle: True withholds
the channel's ready, or its response valid)."""

from __future__ import annotations

import random


def pause_random(rng: random.Random, busy: float):
    """Pause with probability busy in every cycle."""
    while True:
        yield rng.random() < busy


def pause_bursty(rng: random.Random, busy: float, longest: int):
    """Runs of pauses and of free cycles, each 1..longest cycles, about `busy` of the time
    paused: long holds that let the design queue up work behind them."""
    while True:
        paused = rng.random() < busy
        for _ in range(rng.randint(1, longest)):
            yield paused
