"""acg_lane: the pre-integration loss of the design's prompt power against a floating-point
correlation of the same signal, bounded by the specification (architecture page,
"Residual-carrier limit and pre-integration loss").

Two GPS L1 C/A satellites (PRN 3 and 17) in a little noise, quantized to the stored levels, with
carriers at the residual-carrier limit in both directions (carr_rate = +-2^32 / (8 N), N =
preint_samples); two channels, each started aligned with one satellite in code and carrier,
with the prompt on finger 0, run 20 epochs of 4,092 samples in interleaved slots. Every epoch
output is first checked bit-exact against the reference model (LaneScoreboard). Then the
design's prompt power (I^2 + Q^2 of finger 0, scaled by the table amplitude 63) is compared
with acg_indep.preint_float over the same samples and epochs: mixed per sample (the reference)
and once per window at the exact centre phase (which must lose what the theory gives,
|sin(pi N x) / (N sin(pi x))|, within 0.02 dB). The worst loss of the two channels is the
figure, against the specification's 0.29 dB (0.224 dB of pre-integration and 0.063 dB of the
carrier table); it must also be at least 0.15 dB, the pre-integration being there at the limit.
"""

import numpy as np
import pyuvm
from cocotb.triggers import FallingEdge

from env.lane.lane_channel import LaneChannel
from env.lane.lane_preint_signal import PreintSat, composite, prompt_profile
from acg_indep import preint_float as pf
from lane_test_base import STIM_SAMPLES, LaneTestBase

LOSS_BOUND_DB = 0.29
EPOCHS = 20


@pyuvm.test()
class LanePreintLossTest(LaneTestBase):
    SEED = 808

    async def load_samples(self, s_i, s_q):
        b = self.cfg["sbuf_comp_bits"]
        mask = (1 << b) - 1
        self.samples = [(s_i.copy(), s_q.copy()) for _ in range(self.nb)]
        words = ((s_i & mask) << b) | (s_q & mask)
        for band in range(self.nb):
            with open(f"stim_b{band}.hex", "w") as f:
                f.write("\n".join(f"{int(w):x}" for w in words) + "\n")
        self.dut.stim_load_i.value = 1
        await FallingEdge(self.dut.clk)
        self.dut.stim_load_i.value = 0
        await FallingEdge(self.dut.clk)

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        n = self.cfg["preint_samples"]
        limit = (1 << 32) // (8 * n)
        sats = [PreintSat(3, 1000, 0x4000_1234, limit), PreintSat(17, 1000, 0xC000_0042, -limit)]
        s_i, s_q = composite(sats, STIM_SAMPLES, self.cfg["sbuf_comp_bits"], seed=self.SEED)
        await self.load_samples(s_i, s_q)
        self.set_profiles({0: prompt_profile(self.NF)})
        reach = 1000 + (EPOCHS + 1) * 4092
        assert reach < STIM_SAMPLES
        await self.setup_writers_for(1000, reach + 2000, reach, channels=2)
        chans = []
        for k, sat in enumerate(sats):
            cfg, start, shadow = sat.channel()
            ch = LaneChannel(self.chan(k), cfg, start, shadow)
            ch.min_epochs = EPOCHS
            chans.append(ch)
            await self.start_channel(ch)
        slots = -(-(EPOCHS * 4092 + 2000) // (256 * self.L))
        await self.run_script([(chans[i % 2].chan, 256) for i in range(2 * slots)])
        await self.wait_done(2_000_000)
        self.check()
        samples = s_i + 1j * s_q
        losses = []
        for sat, ch in zip(sats, chans):
            got = [e for e in self.monitor.epochs if e["chan"] == ch.chan][:EPOCHS]
            epochs = [(e["start_idx"], e["end_idx"]) for e in got]
            rep = sat.replica(STIM_SAMPLES)
            phase0 = (sat.carr_phase - sat.start_idx * sat.carr_rate) % (1 << 32)
            ref = pf.power(pf.prompt_amplitudes(samples, rep, epochs, phase0, sat.carr_rate))
            win = pf.power(pf.prompt_amplitudes(samples, rep, epochs, phase0, sat.carr_rate,
                                                window=n))
            design = sum(e["acc_i"][0] ** 2 + e["acc_q"][0] ** 2 for e in got) / 63.0 ** 2
            theory = pf.theory_loss_db(sat.carr_rate / 2 ** 32, n)
            loss_win = pf.loss_db(ref, win)
            loss = pf.loss_db(ref, design)
            self.logger.info(f"PRN {sat.prn} x = {sat.carr_rate / 2 ** 32:+.6f}: theory "
                             f"{theory:.4f} dB, float window {loss_win:.4f} dB, design "
                             f"{loss:.4f} dB over {len(got)} epochs")
            assert abs(loss_win - theory) <= 0.02, \
                f"the floating-point window reference loses {loss_win:.4f} dB, theory {theory:.4f}"
            assert loss >= 0.15, f"PRN {sat.prn}: a loss of only {loss:.4f} dB at the limit"
            losses.append(loss)
        worst = float(np.max(losses))
        print(f"FIGURE lane_preint_loss {worst:.3f} dB target <={LOSS_BOUND_DB}")
        assert worst <= LOSS_BOUND_DB, f"pre-integration loss {worst:.3f} dB"
        self.drop_objection()
