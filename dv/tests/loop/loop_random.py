"""Random traffic of the loop-engine tests: coefficient sets with their modes, channel parameters
and rounds of epochs of many channels, with parameter changes, RESET and READ commands between
rounds."""

from __future__ import annotations

from acg_model import loop


def random_pair(rng, saturating=False):
    if rng.random() < 0.15:
        return 0, 0
    if saturating:
        return rng.randrange(1, 1 << 16), rng.randrange(0, 64)
    return rng.randrange(1, 1 << 16), rng.randrange(14, 40)


def random_sets(rng, loop_sets, saturating=False):
    """{set: (ten (M, S) pairs, mode bits)} for every set."""
    return {s: ([random_pair(rng, saturating) for _ in range(loop.NUM_COEFS)],
                rng.randrange(4))
            for s in range(loop_sets)}


def random_params(rng, num_fingers, band_count, loop_sets):
    fingers = [rng.randrange(num_fingers) for _ in range(3)]
    if rng.random() < 0.7:
        fingers = rng.sample(range(num_fingers), 3)
    return dict(
        enable=int(rng.random() < 0.85), override=int(rng.random() < 0.12),
        pilot=int(rng.random() < 0.4), band=rng.randrange(band_count),
        fe=fingers[0], fp=fingers[1], fl=fingers[2], lock_sel=rng.randrange(2),
        set_pull=rng.randrange(loop_sets), set_track=rng.randrange(loop_sets),
        set_long=rng.randrange(loop_sets),
        ratio=rng.choice([0, loop.RATIO_L1, -loop.RATIO_L1, loop.RATIO_L5,
                          rng.getrandbits(20)]) & 0xFFFFF,
        carr_aid=rng.choice([0, rng.randrange(-60000, 60000), rng.getrandbits(32)]) & 0xFFFF_FFFF,
        code_aid=rng.choice([0, rng.randrange(-5000, 5000)]) & 0xFFFF_FFFF,
        carr_ovr=rng.getrandbits(32), code_ovr=rng.getrandbits(32))
