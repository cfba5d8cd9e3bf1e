"""acg_codegen: every finger function of the specification at every tap spacing.

Profiles: plain early, prompt and late taps (one +1 weight), the simple strobe
r[C-1] - r[C+1], the bipolar strobe r[C-2] - 2r[C-1] + 2r[C+1] - r[C+2] and the asymmetrical
strobe r[C-2] - 2r[C-1] + 2r[C+2] - r[C+4] (the correlator thesis, section 4.2.4 and table 9)
around several centre taps C, negated copies, and random functions of up to four weights in
{0, +-1, +-2} reaching |F| = 8; tap spacings of 1 to 4 samples. Each profile runs on a C/A
code at a random rate over several slots. Expected values: the model for every step, and,
independently, each finger value recomputed from the generator's own replica bits with the
specification's formula F_f(n) = sum_j w_fj (1 - 2 r(n - j S)), the replica being +1 before
the channel start.
"""

import pyuvm

from codegen_test_base import CodegenTestBase
from env.lane.lane_codegen_channel import CgChannel
from env.lane.lane_icd_codes import ca_gen_cfg

SHAPES = {
    "tap": {0: 1},
    "simple": {-1: 1, 1: -1},
    "bipolar": {-2: 1, -1: -2, 1: 2, 2: -1},
    "asymmetrical": {-2: 1, -1: -2, 2: 2, 4: -1},
}


def shape(kind, centre, sign=1):
    w = [0] * 16
    for offset, value in SHAPES[kind].items():
        w[centre + offset] = sign * value
    return w


@pyuvm.test()
class CodegenFingersTest(CodegenTestBase):

    def profiles(self):
        nf = self.NF
        funcs = [shape("tap", 0), shape("tap", 7), shape("tap", 15), shape("tap", 3, -1)]
        for centre in (2, 5, 8, 11):
            funcs += [shape("simple", centre), shape("bipolar", centre),
                      shape("asymmetrical", centre), shape("bipolar", centre, -1)]
        funcs.append([2, 0, 0, 0, 2, 0, 0, 0, 2, 0, 0, 0, 2, 0, 0, 0])
        funcs.append([0, -2, 0, -2, 0, -2, 0, -2] + [0] * 8)
        for _ in range(6):
            w = [0] * 16
            for j in self.rng.sample(range(16), 4):
                w[j] = self.rng.choice([-2, -1, 1, 2])
            funcs.append(w)
        return [funcs[i:i + nf] + [[0] * 16] * (nf - len(funcs[i:i + nf]))
                for i in range(0, len(funcs), nf)]

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        plan = []
        channels = []
        for p, fingers in enumerate(self.profiles()):
            for spacing in range(4):
                cfg = dict(ca_gen_cfg(1 + (p * 4 + spacing) % 32), epoch_periods=255)
                start = {"start_idx": 0, "code_chip": self.rng.randrange(1023), "code_frac":
                         self.rng.getrandbits(32), "sec_idx": 0, "period_idx": 0}
                rate = self.rng.randrange(0x1000_0000, 0xA000_0001)
                ch = CgChannel(f"p{p}s{spacing}", cfg, start, fingers, rate, spacing)
                channels.append(ch)
        for rnd in range(3):
            for ch in channels:
                plan.append((ch, self.rng.randrange(6, 30)))
        runs = await self.run_plan(plan)
        # Independent recomputation from the generator's replica bits.
        per_chan = {}
        for run, (ch, _steps) in zip(runs, plan):
            per_chan.setdefault(ch.name, (ch, []))[1].append(run)
        for name, (ch, chan_runs) in per_chan.items():
            bits = [b for run in chan_runs for step in run for b in step["out"]["replica"]]
            spacing = ch.tap_spacing + 1
            run_steps = [s for run in chan_runs for s in run]
            for n in range(len(bits)):
                step = n // self.L
                k = n % self.L
                got = [run_steps[step]["out"]["fingers"][f][k] for f in range(self.NF)]
                for f, weights in enumerate(ch.fingers):
                    want = sum(w * (1 - 2 * (bits[n - j * spacing] if n - j * spacing >= 0
                                             else 0))
                               for j, w in enumerate(weights) if w)
                    assert got[f] == want, f"{name} sample {n} finger {f}: F = {got[f]}, the " \
                        f"formula gives {want} (weights {weights}, spacing {spacing})"
        count = self.check_runs(runs)
        self.logger.info(f"{len(channels)} profile and spacing pairs, {count} steps checked")
        self.drop_objection()
