"""acg_lane: accumulator saturation at the negative limit.

The stimulus and channel of lane_saturation with the carrier held at a constant phase near 225
degrees (table entry 39: c = -47, s = -42), so that the main finger's m_I = u_I c + u_Q s is
negative in every window: the prompt I accumulator passes -(2^31 - 1) within the first epoch
and must stop at -(2^31 - 1) (not at -2^31, and not wrap) with acc_overflow set for that epoch;
after the host commit that spins the carrier, the later epochs must have the flag clear. Every
value against the model.
"""

import pyuvm

from test_lane_saturation import LaneSaturationTest


@pyuvm.test()
class LaneSaturationNegTest(LaneSaturationTest):
    CARR_PHASE = 0x9E00_0000
    SIGN = -1
