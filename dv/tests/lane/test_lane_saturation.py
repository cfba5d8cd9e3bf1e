"""acg_lane: accumulator saturation and the sticky acc_overflow flag.

The band samples are the channel's own replica at full scale on I and Q (so every product of
the main finger adds with the same sign), for a 1,024-chip code at 1/8 chip per sample whose
period divides the stimulus length, with the carrier at a constant phase near 45 degrees and a
main finger of four +2 weights on adjacent taps: the prompt accumulators pass 2^31 - 1 within
the first epoch and must stop at +-(2^31 - 1) with acc_overflow set for that epoch. A host
commit then spins the carrier (fast carrier rate), so the next epochs stay far from the limits
and must have the flag clear. Every value against the model.
"""

import numpy as np
import pyuvm
from cocotb.triggers import FallingEdge

import env.lane.lane_model_path  # noqa: F401
from acg_model.codegen import ReplicaGen
from env.lane.lane_cfg import ACC_MAX
from env.lane.lane_channel import LaneChannel
from lane_test_base import STIM_SAMPLES, LaneTestBase


@pyuvm.test()
class LaneSaturationTest(LaneTestBase):
    MAX_CYCLES = 3_000_000

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        cfg = {"band": 0, "code_src": 0, "code_len": 1024, "lfsr_a_len": 11, "lfsr_a_taps": 0x500,
               "lfsr_a_init": 0x7FF, "lfsr_a_short": 0, "lfsr_b_len": 11, "lfsr_b_taps": 0x402,
               "lfsr_b_init": 0x155, "boc_en": 0, "sec_len": 0, "sec_code": 0,
               "epoch_periods": 64, "loop_closed": 0}
        start = {"start_idx": 0, "code_chip": 0, "code_frac": 0, "sec_idx": 0, "period_idx": 0,
                 "carr_phase": 0x1E00_0000}
        rate = 0x2000_0000                    # 8 samples per chip, 8,192 per period
        shadow = {"code_rate": rate, "carr_rate": 0, "profile": 0, "tap_spacing": 0}
        main = [2, 2, 2, 2] + [0] * 12
        prompt = [0, 1] + [0] * 14
        self.set_profiles({0: [main, prompt] + [[0] * 16] * (self.NF - 2)})
        # Stimulus: the replica at full scale (I = Q = lim (1 - 2 r)).
        gen = ReplicaGen(cfg, start, shadow)
        r = gen.generate(STIM_SAMPLES)["replica"].astype(np.int64)
        lim = (1 << (self.cfg["sbuf_comp_bits"] - 1)) - 1
        s = lim * (1 - 2 * r)
        b = self.cfg["sbuf_comp_bits"]
        mask = (1 << b) - 1
        self.samples = [(s.copy(), s.copy()) for _ in range(self.nb)]
        for band in range(self.nb):
            words = ((s & mask) << b) | (s & mask)
            with open(f"stim_b{band}.hex", "w") as f:
                f.write("\n".join(f"{int(w):x}" for w in words) + "\n")
        self.dut.stim_load_i.value = 1
        await FallingEdge(self.dut.clk)
        self.dut.stim_load_i.value = 0
        # The stimulus repeats every STIM_SAMPLES samples, a whole number of code periods.
        epoch = 64 * 8192
        # The writer starts ahead and moves at half the lane's rate: the channel catches up with
        # it and then follows it in short slots, never lapped.
        await self.setup_writers([20_000] * self.nb, [16 // self.L] * self.nb)
        ch = LaneChannel(self.chan(0), cfg, start, shadow)
        ch.min_epochs = 3
        await self.start_channel(ch)
        await self.run_script([(ch.chan, 256)] * (3 * epoch // (16 * self.L)))
        # After the first epoch boundary's slot load, spin the carrier.
        while not self.monitor.epochs:
            await self.cycles(1000)
        await self.commit(ch, dict(shadow, carr_rate=0x0800_0000))
        await self.wait_done(1_500_000)
        self.check()
        first = self.monitor.epochs[0]
        assert first["flags"]["acc_overflow"], "no acc_overflow in the saturating epoch"
        assert max(abs(v) for v in first["acc_i"] + first["acc_q"]) == ACC_MAX, \
            f"accumulators {first['acc_i']} did not stop at the limit"
        later = [e for e in self.monitor.epochs[2:]]
        assert later and not any(e["flags"]["acc_overflow"] for e in later), \
            "acc_overflow set in an epoch after the carrier spins"
        self.drop_objection()
