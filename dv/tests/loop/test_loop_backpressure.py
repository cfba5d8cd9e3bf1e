"""acg_loop: the random traffic of test_loop_random with back-pressure on every output (40 % of
the cycles without update ready or record ready, at most one record every three cycles) and
gaps in the lock unit's offers; nothing lost, records in the order the epochs were taken, every
value bit-exact against the model."""

import pyuvm

from test_loop_random import LoopRandomTest


@pyuvm.test()
class LoopBackpressureTest(LoopRandomTest):
    SEED = 3
    GAP_PCT = 30
    UPD_STALL_PCT = 40
    REC_STALL_PCT = 40
    REC_SPACING = 3
