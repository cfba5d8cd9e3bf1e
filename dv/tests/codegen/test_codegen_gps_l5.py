"""acg_codegen: GPS L5 I5 and Q5 codes against IS-GPS-705, with the XA short cycle.

PRNs 1 to 3 of I5 and Q5 run one slot each over a whole 10,230-chip period at 0.5 chip per
sample: register A is XA (reloaded after 8,190 chips, lfsr_a_short), register B starts at the
initial XB state of IS-GPS-705 tables 3-Ia and 3-Ib typed in dv/env/lane/lane_icd_codes.py. Expected
values: the chips of a plain XA/XB generator written from IS-GPS-705 section 3.3.2.2 with the
typed initial states (which the same file checks against the typed XB code advances), and every
step against the reference model. One more slot starts I5 PRN 1 just before the XA reload.
"""

import pyuvm

from codegen_test_base import CodegenTestBase, prompt_fingers
from env.lane.lane_codegen_channel import CgChannel
from env.lane.lane_icd_codes import L5_I5_XB_INIT, L5_Q5_XB_INIT, L5_XA_SHORT, l5_chips, l5_gen_cfg, \
    stage_mask

HALF_CHIP_RATE = 0x8000_0000


@pyuvm.test()
class CodegenGpsL5Test(CodegenTestBase):
    MAX_CYCLES = 600_000

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        n_chips = 10230
        steps = -(-2 * n_chips // self.L)
        plan = []
        for name, table in (("I5", L5_I5_XB_INIT), ("Q5", L5_Q5_XB_INIT)):
            for prn, init in table.items():
                xb = stage_mask(init)
                cfg = dict(l5_gen_cfg(xb), epoch_periods=255)
                start = {"start_idx": 0, "code_chip": 0, "code_frac": 0, "sec_idx": 0,
                         "period_idx": 0}
                ch = CgChannel(f"{name}-{prn}", cfg, start, prompt_fingers(self.NF, self.rng),
                               HALF_CHIP_RATE)
                ch.want, ch.first_chip = l5_chips(xb), 0
                plan.append((ch, steps))
        xb = stage_mask(L5_I5_XB_INIT[1])
        first = L5_XA_SHORT - 3
        ch = CgChannel("I5-1-reload", dict(l5_gen_cfg(xb), epoch_periods=255),
                       {"start_idx": 0, "code_chip": first, "code_frac": 0x7000_0000,
                        "sec_idx": 0, "period_idx": 0},
                       prompt_fingers(self.NF, self.rng), HALF_CHIP_RATE)
        ch.want, ch.first_chip = l5_chips(xb), None
        plan.append((ch, 64))
        runs = await self.run_plan(plan)
        for run, (ch, _steps) in zip(runs, plan):
            if ch.first_chip is None:
                continue
            replica = [b for step in run for b in step["out"]["replica"]]
            chips = replica[0::2][:n_chips]
            bad = [i for i in range(n_chips) if chips[i] != ch.want[i]]
            assert not bad, f"{ch.name}: {len(bad)} chips differ from XA xor XB, first at " \
                f"chip {bad[0]}"
        count = self.check_runs(runs)
        self.logger.info(f"{len(plan)} slots, {count} steps checked")
        self.drop_objection()
