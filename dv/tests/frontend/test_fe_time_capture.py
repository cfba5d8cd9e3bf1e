"""acg_frontend time capture: a strobe on time_capture_i captures the port count with a fixed
latency and sets captured; a second strobe while captured keeps the first value and sets lost;
the clear request clears both; a later strobe captures again with the same latency.

The port count counts valid samples since the port reset; the playback starts after the reset,
so it equals the number of entries played (every entry valid).
"""

import pyuvm
from cocotb.triggers import Timer
from cocotb.utils import get_sim_time

from env.fe.fe_test_base import FeTestBase, fe_args
from env.rf.rf_stimulus import uniform_codes

# The front end's unit page (time capture): if sample-clock edge k is the first to see the strobe
# high, the capture is the number of valid pin samples presented at edges up to and including k;
# a metastable first synchronizer stage may add one sample. The strobe rises between two edges,
# so k is the next edge and that number is the count of entries played when the strobe rises.
MAX_LATENCY = 1


@pyuvm.test()
class FeTimeCaptureTest(FeTestBase):
    """Captured, lost, clear, and a second capture with the same latency."""

    WATCHDOG_CYCLES = 2_000_000

    async def strobe(self) -> int:
        """A strobe of a few sample periods, rising 100 ps after a falling edge of port 0's
        sample clock (its falling edges are at whole periods); returns the entries played at
        its rising edge."""
        now = get_sim_time("ps")
        await Timer(self.rf_ps - now % self.rf_ps + 100, "ps")
        count = self.player.played(0)
        self.dut.time_capture_i.value = 1
        await Timer(4 * self.rf_ps, "ps")
        self.dut.time_capture_i.value = 0
        await Timer(20 * self.rf_ps, "ps")
        return count

    async def run_body(self):
        bits = self.cfg["port_sample_bits"]
        i_codes, q_codes = uniform_codes(3, 60000, 2, bits)
        fe = fe_args(decim=1)
        await self.start_and_play(0, 0, fe, i_codes, q_codes, wait_done=False)
        await Timer(3000 * self.rf_ps, "ps")
        stat = self.fe.stat(0)
        assert not stat.captured and not stat.capture_lost, "capture flags set before a strobe"

        at1 = await self.strobe()
        stat = self.fe.stat(0)
        assert stat.captured and not stat.capture_lost, "first strobe: captured not set"
        latency1 = stat.time_capture - at1
        assert 0 <= latency1 <= MAX_LATENCY, \
            f"capture {stat.time_capture} for {at1} samples presented when the strobe rose"
        self.logger.info(f"capture {stat.time_capture}, {at1} samples presented at the strobe")
        first_value = stat.time_capture

        await Timer(1000 * self.rf_ps, "ps")
        await self.strobe()
        stat = self.fe.stat(0)
        assert stat.captured and stat.capture_lost, "second strobe: lost not set"
        assert stat.time_capture == first_value, "second strobe overwrote the first capture"

        await self.fe.pulse_clear(0, captured=True)
        await Timer(20 * self.rf_ps, "ps")
        stat = self.fe.stat(0)
        assert not stat.captured and not stat.capture_lost, "clear left a capture flag set"

        await Timer(777 * self.rf_ps, "ps")
        at3 = await self.strobe()
        stat = self.fe.stat(0)
        assert stat.captured and not stat.capture_lost, "third strobe: captured not set"
        assert stat.time_capture - at3 == latency1, \
            f"latency {stat.time_capture - at3} differs from the first {latency1}"
        await self.player.wait_done(0)
        await self.drain()
