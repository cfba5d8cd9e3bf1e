"""acg_codegen: BOC(1,1) subcarrier and secondary-code signs.

C/A and E5a primary codes with the secondary codes of the interface specifications (NH10 and
NH20 of IS-GPS-705 section 3.3.2.2, the E5a-I CS20 of the Galileo OS SIS ICD, typed in
dv/env/lane/lane_icd_codes.py) and random secondary codes of up to 128 chips, with BOC off and on,
starting at any secondary-code index, at rates from 0.1 to 0.625 chip per sample over many
code periods (epoch_periods 255, no cut). Expected values: the model for every step and,
independently, r(n) = c(n) xor boc(n) xor sec(n) recomputed per sample from the code phase
P(n) = P(0) + n R: c the chip of the typed code at floor(P), boc the top fraction bit of P when
BOC is on, sec bit sec_idx of the secondary code, sec_idx stepping at every period end.
"""

import pyuvm

from codegen_test_base import CodegenTestBase, prompt_fingers
from env.lane.lane_codegen_channel import CgChannel
from env.lane.lane_icd_codes import NH10, NH20, E5A_I_SECONDARY_HEX, E5A_I_START_OCTAL, ca_chips, \
    ca_gen_cfg, e5a_chips, e5a_gen_cfg, hex_chips


def sec_word(chips):
    return sum(int(c) << i for i, c in enumerate(chips))


@pyuvm.test()
class CodegenBocSecTest(CodegenTestBase):
    MAX_CYCLES = 600_000

    def cases(self):
        cs20 = hex_chips(*E5A_I_SECONDARY_HEX)
        rnd128 = [self.rng.getrandbits(1) for _ in range(128)]
        rnd37 = [self.rng.getrandbits(1) for _ in range(37)]
        ca = ("ca", ca_gen_cfg(7), ca_chips(7))
        e5a = ("e5a", e5a_gen_cfg(E5A_I_START_OCTAL[2]), e5a_chips(E5A_I_START_OCTAL[2]))
        # (primary, secondary chips, BOC, rate, periods to run)
        return [
            (ca, [int(c) for c in NH10], 0, 0x8000_0000, 12),
            (ca, [int(c) for c in NH20], 1, 0x4000_0000, 22),
            (ca, cs20, 1, 0xA000_0000, 22),
            (ca, rnd128, 0, 0x9000_0000, 130),
            (ca, rnd37, 1, 0x2000_0000, 6),
            (ca, [], 1, 0x6000_0000, 3),
            (e5a, cs20, 0, 0x8000_0000, 2),
            (e5a, [int(c) for c in NH20], 1, 0x9999_9999, 2),
        ]

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        plan = []
        for idx, ((pname, gen_cfg, code), sec, boc, rate, periods) in enumerate(self.cases()):
            code_len = gen_cfg["code_len"]
            cfg = dict(gen_cfg, epoch_periods=255, boc_en=boc, sec_len=len(sec),
                       sec_code=sec_word(sec))
            sec_idx = self.rng.randrange(len(sec)) if len(sec) >= 2 else 0
            start = {"start_idx": 0, "code_chip": self.rng.randrange(code_len),
                     "code_frac": self.rng.getrandbits(32), "sec_idx": sec_idx,
                     "period_idx": 0}
            ch = CgChannel(f"{pname}{idx}", cfg, start, prompt_fingers(self.NF, self.rng), rate)
            ch.code, ch.sec, ch.start0, ch.boc = code, sec, start, boc
            samples = (periods * code_len << 32) // rate
            steps = -(-samples // self.L)
            # Several slots per case, the channel handed over between them.
            while steps > 0:
                n = min(steps, self.rng.randrange(50, 400))
                plan.append((ch, n))
                steps -= n
        runs = await self.run_plan(plan)
        per_chan = {}
        for run, (ch, _n) in zip(runs, plan):
            per_chan.setdefault(ch.name, (ch, []))[1].extend(run)
        for name, (ch, steps) in per_chan.items():
            bits = [b for s in steps for b in s["out"]["replica"]]
            code_len = len(ch.code)
            phase = (ch.start0["code_chip"] << 32) | ch.start0["code_frac"]
            span = code_len << 32
            sec_len = len(ch.sec)
            for n, got in enumerate(bits):
                p = phase + n * ch.code_rate
                wraps, pos = divmod(p, span)
                chip = pos >> 32
                want = ch.code[chip]
                if ch.boc:
                    want ^= (pos >> 31) & 1
                if sec_len >= 2:
                    want ^= ch.sec[(ch.start0["sec_idx"] + wraps) % sec_len]
                assert got == want, \
                    f"{name} sample {n} (chip {chip}, period {wraps}): r = {got}, want {want}"
        count = self.check_runs(runs)
        self.logger.info(f"{len(per_chan)} channels, {count} steps checked")
        self.drop_objection()
