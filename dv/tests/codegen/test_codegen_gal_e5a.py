"""acg_codegen: Galileo E5a-I and E5a-Q primary codes against the Galileo OS SIS ICD.

PRNs 1 to 5 of E5a-I and E5a-Q run one slot each over a whole 10,230-chip period at 0.5 chip
per sample: register A is the ICD's register 1 (all ones), register B its register 2 with the
octal start value of the PRN, both 14 stages, typed in dv/env/lane/lane_icd_codes.py. Expected
values: the first 24 chips of E5a-I PRN 1 as the ICD's code listing gives them in hexadecimal
(3CEA9D), the chips of a plain two-register generator written from the ICD's register
description for every code, and every step against the reference model.
"""

import pyuvm

from codegen_test_base import CodegenTestBase, prompt_fingers
from env.lane.lane_codegen_channel import CgChannel
from env.lane.lane_icd_codes import E5A_I_START_OCTAL, E5A_Q_START_OCTAL, e5a_chips, e5a_gen_cfg, \
    hex_chips

HALF_CHIP_RATE = 0x8000_0000
E5A_I_PRN1_FIRST24 = 0x3CEA9D


@pyuvm.test()
class CodegenGalE5aTest(CodegenTestBase):
    MAX_CYCLES = 800_000

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        n_chips = 10230
        steps = -(-2 * n_chips // self.L)
        plan = []
        for name, table in (("E5aI", E5A_I_START_OCTAL), ("E5aQ", E5A_Q_START_OCTAL)):
            for prn, start_value in table.items():
                cfg = dict(e5a_gen_cfg(start_value), epoch_periods=255)
                start = {"start_idx": 0, "code_chip": 0, "code_frac": 0, "sec_idx": 0,
                         "period_idx": 0}
                ch = CgChannel(f"{name}-{prn}", cfg, start, prompt_fingers(self.NF, self.rng),
                               HALF_CHIP_RATE)
                ch.want = e5a_chips(start_value)
                plan.append((ch, steps))
        runs = await self.run_plan(plan)
        for run, (ch, _steps) in zip(runs, plan):
            replica = [b for step in run for b in step["out"]["replica"]]
            chips = replica[0::2][:n_chips]
            if ch.name == "E5aI-1":
                assert chips[:24] == hex_chips(E5A_I_PRN1_FIRST24, 24), \
                    f"E5a-I PRN 1 first 24 chips {chips[:24]}"
            bad = [i for i in range(n_chips) if chips[i] != ch.want[i]]
            assert not bad, f"{ch.name}: {len(bad)} chips differ, first at chip {bad[0]}"
        count = self.check_runs(runs)
        self.logger.info(f"{len(plan)} slots, {count} steps checked")
        self.drop_objection()
