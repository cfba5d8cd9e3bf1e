"""acg_loop: coefficients over the whole range (shifts 0..63, mantissas to 65,535), so that the
predictor state (w, a and the symbol sum s at 48 bits, p modulo 2^32), the code integrator C
(52 bits), the 24-bit advance and word limits, the carrier word's wrap and the code word's
clamp to 0 .. CodeRateMax all engage; random epochs of many channels, bit-exact against the
model."""

import pyuvm

from test_loop_random import LoopRandomTest


@pyuvm.test()
class LoopSaturationTest(LoopRandomTest):
    SATURATING = True
    SEED = 2
