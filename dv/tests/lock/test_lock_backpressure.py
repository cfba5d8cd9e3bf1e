"""acg_lock: the random traffic of test_lock_random with back-pressure on the output (half of
the cycles without out_ready) and random gaps in the lanes' offers: nothing lost or repeated,
outputs in the order taken, held stable until taken (harness assertions), every value
bit-exact against the model."""

import pyuvm

from test_lock_random import LockRandomTest


@pyuvm.test()
class LockBackpressureTest(LockRandomTest):
    SEED = 13
    GAP_PCT = 30
    OUT_STALL_PCT = 50
