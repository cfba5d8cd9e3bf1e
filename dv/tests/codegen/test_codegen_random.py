"""acg_codegen: random short codes at up to the maximum code rate, with epoch cuts, null
steps, shadow changes at epoch starts and back-to-back slots of interleaved channels.

Four channels with random dual-LFSR codes of 6 to 90 chips (random register lengths, taps,
initial states and register-A reload intervals), one to four periods per epoch, BOC and
secondary codes on some, code rates up to CodeRateMax (0.625 chip per sample: up to five chip
transitions per group of eight samples, three per group of four), start phases anywhere in the
code, take turns in slots of 4 to 40 steps; 10 % of the steps are null. Each slot is prepared
from the state and history the generator gave at the end of the channel's previous slot. At
every epoch start the channel may change its code rate, tap spacing and finger functions.
Every step is checked against the reference model: cut position, mask, replica bits, finger
values of every finger, code state (chip, fraction, period, secondary index, register states
and count) and history.
"""

import pyuvm

from codegen_random_cfg import random_channel_fields, random_fingers, random_rate
from codegen_test_base import CodegenTestBase
from env.lane.lane_codegen_channel import CgChannel


@pyuvm.test()
class CodegenRandomTest(CodegenTestBase):
    NULL_PCT = 10
    SLOTS = 240

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        channels = []
        for n in range(4):
            cfg, start = random_channel_fields(self.rng)
            changes = [{"code_rate": random_rate(self.rng),
                        "tap_spacing": self.rng.randrange(4),
                        "fingers": random_fingers(self.rng, self.NF)} for _ in range(200)]
            ch = CgChannel(f"ch{n}", cfg, start, random_fingers(self.rng, self.NF),
                           random_rate(self.rng), self.rng.randrange(4), shadow_changes=changes)
            channels.append(ch)
        plan = []
        for i in range(self.SLOTS):
            plan.append((channels[i % 4] if self.rng.random() < 0.8 else
                         self.rng.choice(channels), self.rng.randrange(4, 41)))
        runs = await self.run_plan(plan)
        count = self.check_runs(runs)
        cuts = sum(1 for run in runs for s in run if s["cut"] and not s["null"])
        nulls = sum(1 for run in runs for s in run if s["null"])
        assert cuts >= 20, f"only {cuts} epoch cuts in {count} steps"
        assert nulls >= 20, f"only {nulls} null steps in {count} steps"
        self.logger.info(f"{len(plan)} slots, {count} steps, {cuts} cuts, {nulls} null steps")
        self.drop_objection()
