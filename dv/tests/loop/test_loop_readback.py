"""acg_loop: the random traffic of test_loop_random with READ and READ_PENDING commands between
rounds; the state in LOOP_RB0..15 (valid, FLL reference and quarter, update and symbol flags,
the pending mark and timing, base words, the predictor p, w, a, yp, the code integrator C, the
last update's words, the symbol sum s) and the staging registers after READ_PENDING must equal
the model's after random epochs, parameter changes (deferred ones among them) and RESET
commands."""

import pyuvm

from test_loop_random import LoopRandomTest


@pyuvm.test()
class LoopReadbackTest(LoopRandomTest):
    SEED = 4
    READBACK = True
