"""acg_top open loop, end to end: GPS L1 C/A satellites with short codes, noise, quantized and
played on RF port 0; conditioner, band buffer, both lanes (handset) or the one lane
(wearable), the loop engine with its loops disabled, and the epoch ring in system memory.
Several channels run on host-set NCO words near their satellites; every band word matches the
front-end model and every epoch record in memory equals the model's record bit for bit (lane
model, loop-engine record fields, record packing), in epoch order per channel."""

import cocotb
import pyuvm

from env.top.top_track_base import TopTrackTestBase


@pyuvm.test()
class TopOpenLoopTest(TopTrackTestBase):
    CHANNELS = (0, 1, 2, 5)
    EPOCHS = 6
    SEED = 41
    CODE_ERR_CHIPS = 0.1
    FREQ_ERR_HZ = 20.0

    def build_phase(self):
        super().build_phase()
        self.DECIM_CODE = int(cocotb.plusargs.get("decim", 0))
        self.CODE_BITS = int(cocotb.plusargs.get("code_bits", self.cfg["port_sample_bits"]))

    async def run_body(self):
        result = await self.run_tracking()
        for row in self.summary(result["tracks"]):
            self.report(f"open loop: channel {row['chan']}: {row['records']} records equal "
                        f"to the model, prompt I/Q power {row['iq_ratio']:.1f}")
