"""acg_loop: the latency test of test_loop_latency with the record drain slowed to one record
every 16 cycles (half the rate of record assembly on a handset, as a back-pressured epoch ring
would take them): the loop updates must not follow the record drain (the requirement's 1,500
core cycles from epoch close to write-back, with all 128 channels closing together)."""

import pyuvm

from test_loop_latency import LoopLatencyTest


@pyuvm.test()
class LoopLatencySlowDrainTest(LoopLatencyTest):
    SEED = 12
    SLOW_SPACING = 16
    FIGURE = "loop_latency_slow_drain"
