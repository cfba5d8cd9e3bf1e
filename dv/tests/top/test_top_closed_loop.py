"""acg_top closed loop, end to end: a composite of GPS L1 C/A satellites (short codes, data
bits, noise) quantized to 2 or 4 bits (+code_bits) on RF port 0. Channels are configured over
AXI4-Lite with loop_closed and the loop engine's parameters and coefficient sets, started with
a code and a carrier error, and pulled in by the hardware loops (update from epoch e applied at
boundary e + 2). Every epoch record in memory equals the model chain's record bit for bit; at
the end each channel tracks: over the last eight epochs the mean carrier rate within 30 Hz of
the satellite's Doppler (about 3 degrees of phase per epoch) and the prompt power in I at least
four times the power in Q."""

import cocotb
import pyuvm

from env.top.top_track_base import TopTrackTestBase


@pyuvm.test()
class TopClosedLoopTest(TopTrackTestBase):
    CHANNELS = (0, 1, 2, 3)
    CLOSED = True
    EPOCHS = 16
    SEED = 52
    CODE_ERR_CHIPS = 0.2
    FREQ_ERR_HZ = 40.0
    WATCHDOG_CYCLES = 20_000_000

    def build_phase(self):
        super().build_phase()
        self.CODE_BITS = int(cocotb.plusargs.get("code_bits", self.cfg["port_sample_bits"]))
        self.SEED += self.CODE_BITS

    async def run_body(self):
        result = await self.run_tracking()
        rows = self.summary(result["tracks"])
        for row in rows:
            self.report(f"closed loop ({self.CODE_BITS}-bit): channel {row['chan']}: "
                        f"{row['records']} records equal to the model, carrier error "
                        f"{row['carr_err_hz']:+.1f} Hz, prompt I/Q power {row['iq_ratio']:.1f}")
        for row in rows:
            assert abs(row["carr_err_hz"]) <= 30.0, f"channel {row['chan']}: carrier error " \
                f"{row['carr_err_hz']:+.1f} Hz after {row['records']} epochs"
            assert row["iq_ratio"] >= 4.0, f"channel {row['chan']}: prompt I/Q power " \
                f"{row['iq_ratio']:.1f}: not phase locked"
