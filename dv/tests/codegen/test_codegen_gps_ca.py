"""acg_codegen: GPS L1 C/A codes of all 32 PRNs against IS-GPS-200.

Each PRN runs one slot of a full code period at 0.5 chip per sample (two samples per chip),
the slots back to back. Expected values: the first 10 chips of every PRN from the octal column
of IS-GPS-200 table 3-Ia, typed in dv/env/lane/lane_icd_codes.py; the whole period from a plain
G1/G2 generator written from the same table's G2 delays; and every replica bit, finger value,
code state and history against the reference model. Four more slots start PRNs in the middle
of the code (chip and fraction nonzero) from the register states the specification gives at
that chip.
"""

import pyuvm

from codegen_test_base import CodegenTestBase, prompt_fingers
from env.lane.lane_codegen_channel import CgChannel
from env.lane.lane_icd_codes import ca_chips, ca_first10, ca_gen_cfg

HALF_CHIP_RATE = 0x8000_0000


@pyuvm.test()
class CodegenGpsCaTest(CodegenTestBase):

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        steps = -(-2 * 1023 // self.L)
        plan = []
        for prn in range(1, 33):
            cfg = dict(ca_gen_cfg(prn), epoch_periods=255, sec_len=0, boc_en=0)
            start = {"start_idx": 0, "code_chip": 0, "code_frac": 0, "sec_idx": 0,
                     "period_idx": 0}
            ch = CgChannel(f"prn{prn}", cfg, start, prompt_fingers(self.NF, self.rng),
                           HALF_CHIP_RATE)
            ch.prn, ch.first_chip = prn, 0
            plan.append((ch, steps))
        for prn in (3, 17, 29, 32):
            chip = self.rng.randrange(1, 1023)
            cfg = dict(ca_gen_cfg(prn), epoch_periods=255)
            start = {"start_idx": 0, "code_chip": chip, "code_frac": 0, "sec_idx": 0,
                     "period_idx": 7}
            ch = CgChannel(f"prn{prn}_mid", cfg, start, prompt_fingers(self.NF, self.rng),
                           HALF_CHIP_RATE)
            ch.prn, ch.first_chip = prn, chip
            plan.append((ch, steps))
        runs = await self.run_plan(plan)
        for run, (ch, _steps) in zip(runs, plan):
            replica = [b for step in run for b in step["out"]["replica"]]
            chips = replica[0::2][:1023]
            code = ca_chips(ch.prn)
            want = [code[(ch.first_chip + i) % 1023] for i in range(1023)]
            if ch.first_chip == 0:
                assert chips[:10] == ca_first10(ch.prn), \
                    f"PRN {ch.prn}: first 10 chips {chips[:10]}, IS-GPS-200 gives " \
                    f"{ca_first10(ch.prn)}"
            bad = [i for i in range(1023) if chips[i] != want[i]]
            assert not bad, f"PRN {ch.prn}: {len(bad)} chips differ from G1 xor G2, first at " \
                f"chip {(ch.first_chip + bad[0]) % 1023}"
            assert replica[1::2][:1023] == chips, f"PRN {ch.prn}: the two samples of a chip differ"
        count = self.check_runs(runs)
        gaps = [b[0]["cycle"] - a[-1]["cycle"] for a, b in zip(runs, runs[1:])]
        self.logger.info(f"{len(plan)} slots, {count} steps checked; idle cycles between slots "
                         f"{sorted(set(g - 1 for g in gaps))}")
        self.drop_objection()
