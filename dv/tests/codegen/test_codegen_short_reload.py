"""acg_codegen: register-A reload intervals of 1 to 5 chips (lfsr_a_short below CodeLenMin).

An interval shorter than six chips can restart register A several times within one group (up
to five at L = 8 and CodeRateMax), at offsets that follow from the chips counted since the last
reload, and again after every period start within the group (code generator page, "Register-A
reloads"). The traffic of codegen_random (four channels in slots of 4 to 40 steps, 10 % null
steps, code rates up to CodeRateMax, rate, tap and finger changes at epoch starts) with codes
of 6 to 60 chips and lfsr_a_short drawn from 1 to 5 (four different values). Every step against
the reference model: cut, mask, replica bits, finger values, code state (register states and
the reload count included) and history.
"""

import pyuvm

from codegen_random_cfg import random_channel_fields
from test_codegen_random import CodegenRandomTest


@pyuvm.test()
class CodegenShortReloadTest(CodegenRandomTest):
    SEED = 6061
    SLOTS = 200

    def channel_fields(self, n: int):
        if n == 0:
            self.shorts = [1, 2, 3, 4, 5]
            self.rng.shuffle(self.shorts)
        cfg, start = random_channel_fields(self.rng, code_len_range=(6, 61))
        cfg["lfsr_a_short"] = self.shorts[n]
        return cfg, start
