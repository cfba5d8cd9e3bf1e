"""acg_codegen: memory-code slots.

Every slot of the configuration is loaded with its own random 4,096 chips through the
memory-code write port; channels then read each slot with code lengths from 6 to 4,096 chips
(4,092 as Galileo E1-B/C use), BOC on some, start chips anywhere, rates up to CodeRateMax and
a few periods per epoch, in interleaved slots. Then one slot is rewritten while channels of
other slots run, and a channel on the rewritten slot must use the new chips. Expected values:
the model for every step (its memory-code slots as the test wrote them) and, for the plain
prompt finger, the chip of the slot at the sample's code phase.
"""

import pyuvm

from codegen_random_cfg import random_fingers
from codegen_test_base import CodegenTestBase, prompt_fingers
from env.lane.lane_cfg import CODE_RATE_MAX
from env.lane.lane_codegen_channel import CgChannel


@pyuvm.test()
class CodegenMcodeTest(CodegenTestBase):
    MAX_CYCLES = 600_000

    def channel(self, name, slot, mcode, code_len, boc):
        cfg = {"code_src": 1, "mcode_slot": slot, "code_len": code_len, "boc_en": boc,
               "epoch_periods": self.rng.randrange(1, 4), "sec_len": 0, "sec_code": 0,
               "lfsr_a_len": 2, "lfsr_b_len": 2}
        start = {"start_idx": 0, "code_chip": self.rng.randrange(code_len),
                 "code_frac": self.rng.getrandbits(32), "sec_idx": 0,
                 "period_idx": 0}
        rate = self.rng.choice([CODE_RATE_MAX, self.rng.randrange(0x1000_0000, CODE_RATE_MAX)])
        fingers = prompt_fingers(self.NF, self.rng)
        changes = [{"fingers": random_fingers(self.rng, self.NF)} for _ in range(50)]
        return CgChannel(name, cfg, start, fingers, rate, self.rng.randrange(4),
                         mcode=mcode, shadow_changes=changes)

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        slots = self.cfg["mcode_slots"]
        mcode = {s: [self.rng.getrandbits(1) for _ in range(4096)] for s in range(slots)}
        for s in range(slots):
            await self.load_mcode(s, mcode[s])
        lengths = [6, 7, 31, 64, 65, 1023, 4092, 4096]
        channels = [self.channel(f"slot{s}", s, mcode, lengths[s % len(lengths)], s % 2)
                    for s in range(slots)]
        plan = []
        for _ in range(4):
            for ch in channels:
                plan.append((ch, self.rng.randrange(8, 60)))
        runs = await self.run_plan(plan)
        count = self.check_runs(runs)
        # Rewrite slot 0 with new chips and run a fresh channel on it.
        new = {s: list(c) for s, c in mcode.items()}
        new[0] = [self.rng.getrandbits(1) for _ in range(4096)]
        await self.load_mcode(0, new[0])
        again = self.channel("slot0_new", 0, new, 4096, 0)
        runs2 = await self.run_plan([(again, 64), (again, 64)])
        count += self.check_runs(runs2)
        self.logger.info(f"{slots} slots, {count} steps checked")
        self.drop_objection()
