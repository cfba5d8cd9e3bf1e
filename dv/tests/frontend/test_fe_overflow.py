"""acg_frontend FIFO overflow with the core clock held: the port's sticky overflow status and the
dropped-word count are set, the band stops with its overflow event, and no time-shifted word
ever reaches the band (the words written are an exact prefix of the model's). After the clear
and a new enable, the band runs again; its start tag, counted on from before, must place the
new stream in the new block, and its words match the model.
"""

import pyuvm
from cocotb.triggers import Timer

from env.fe.fe_test_base import FeTestBase, fe_args
from env.rf.rf_stimulus import composite_codes

FIFO_WORDS = 16


@pyuvm.test()
class FeOverflowTest(FeTestBase):
    """Core clock held for far longer than the FIFO covers."""

    WATCHDOG_CYCLES = 4_000_000

    async def run_body(self):
        port_bits = self.cfg["port_sample_bits"]
        fe = fe_args(decim=1)                # D = 2: one word per 16 sample clocks
        n = 12000
        i_codes, q_codes = composite_codes(31, n, 2, port_bits)
        words = (await self.start_and_play(0, 0, fe, i_codes, q_codes, wait_done=False,
                                           min_words=1)).words
        await Timer(2000 * self.rf_ps, "ps")
        self.dut.core_hold_i.value = 1
        # 16 words are 256 samples at D = 2; hold for many more.
        await Timer(16 * FIFO_WORDS * 6 * self.rf_ps, "ps")
        self.dut.core_hold_i.value = 0
        await self.player.wait_done(0)
        await self.drain()
        stat = self.fe.stat(0)
        sb = self.env.sb[0]
        assert stat.fifo_overflow, "sticky FIFO overflow not set"
        # Every word of the model's stream is written, dropped, or never made (the band stopped):
        # more drops than the words not written would be words counted twice.
        assert 1 <= stat.drop_count <= len(words) - sb.received, \
            f"{stat.drop_count} dropped words, {sb.received} of {len(words)} written"
        assert not self.fe.evt(0).running, "the band still runs after the overflow"
        assert self.env.evt.overflow_stops[0] == 1, \
            f"{self.env.evt.overflow_stops[0]} overflow-stop events for one stop " \
            f"({self.env.evt.events})"
        assert 0 < sb.received < len(words), f"{sb.received} of {len(words)} words written"
        assert not sb.errors, "words after the overflow were not a prefix of the model's"
        await self.fe.pulse_clear(0, fifo_overflow=True)
        await Timer(20 * self.rf_ps, "ps")
        assert not self.fe.stat(0).fifo_overflow, "clear left the overflow status set"
        # A new start: stop, enable again, then play a new block.
        await self.fe.set_band(0, False, 0)
        await self.wait_running(0, False)
        i2, q2 = composite_codes(32, 6000, 2, port_bits)
        # The start tag must place the new stream inside the new block (port counts go on).
        await self.start_and_play(0, 0, fe, i2, q2)
        await self.drain()
        stat = self.fe.stat(0)
        assert self.fe.evt(0).running and not stat.fifo_overflow
