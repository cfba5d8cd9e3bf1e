"""acg_frontend band restarts while the port streams: several enables in quick succession while
the run message crosses, and old-run words in flight at each restart.

Per round, with the port streaming one long block, the band is stopped and enabled again
`enables` times on consecutive core cycles (4 to 9 enables, so more than the values of a 2-bit
run generation, all while the first run message of the burst is still crossing), the last
enable with a new configuration (decimation and shift alternate between two settings). By the
front-end specification ("Port-to-band mapping and band control") the newest generation
restarts the port, the writer drops every word until the new stream's first word, and the new
stream starts with a start tag counted on from the port's samples: the test requires a new
start-of-stream word, places it in the block from the start tag alone, and compares every word
after it with the reference model run on the block from there with the last enable's
configuration. Words of the earlier run still in the FIFO or the pipeline at the restart must
never appear after it (the scoreboard compares in order against the new run's model).
"""

import pyuvm
from cocotb.triggers import Timer

from env.regs import regmap as rm
from env.fe.band_align import MAX_START_OFFSET
from env.fe.fe_test_base import FeTestBase, decim_factor, fe_args
from env.rf.rf_stimulus import composite_codes

BLOCK = 60000
WORDS_PER_ROUND = 120
ENABLES = (4, 5, 8, 9, 4, 6)


@pyuvm.test()
class FeRestartBurstTest(FeTestBase):
    """Bursts of enables on a streaming port; every new stream checked against the model."""

    WATCHDOG_CYCLES = 6_000_000

    async def run_body(self):
        port_bits = self.cfg["port_sample_bits"]
        settings = [fe_args(decim=1, shift=8), fe_args(decim=2, shift=9)]
        i_codes, q_codes = composite_codes(41, BLOCK, 2, port_bits)
        sb = self.env.sb[0]
        mon = self.env.wr_mon[0]
        await self.start_and_play(0, 0, settings[0], i_codes, q_codes, wait_done=False,
                                  min_words=1)
        block_start = self.env.rf[0].driver.played_before
        for rnd, enables in enumerate(ENABLES):
            await self.wait_words(sb, WORDS_PER_ROUND, f"round {rnd} before the restart")
            fe = settings[(rnd + 1) % 2]
            starts = mon.starts
            burst_at = self.player.played(0)
            await self.fe.set_cfg(0, rm.fe_cfg(**fe))
            for _ in range(enables):
                await self.fe.set_band(0, False, 0)
                await self.fe.set_band(0, True, 0)
            await self.wait_running(0, True)
            for _ in range(4000):
                if mon.starts > starts:
                    break
                await Timer(16 * self.rf_ps, "ps")
            else:
                raise AssertionError(f"round {rnd}: no start-of-stream word after {enables} "
                                     "enables in a row")
            assert mon.starts == starts + 1, \
                f"round {rnd}: {mon.starts - starts} stream starts after one burst of enables"
            d = decim_factor(fe["decim"])
            offset = self.fe.stat(0).start_tag - (d - 1) - block_start
            assert burst_at <= offset <= burst_at + MAX_START_OFFSET + 8 * enables, \
                f"round {rnd}: start tag places the stream at sample {offset} of the block, " \
                f"the enables came at sample {burst_at}"
            model = self.frontend(fe).run(i_codes[offset:], q_codes[offset:])
            sb.expect(model.words, WORDS_PER_ROUND)
            self.logger.warning(f"round {rnd}: {enables} enables, new stream at block sample "
                                f"{offset}, D = {d}")
        await self.wait_words(sb, WORDS_PER_ROUND, "last round")
        assert not sb.errors, f"stream words differ from the model: {sb.errors[0]}"

    async def wait_words(self, sb, words, what):
        for _ in range(20000):
            if sb.matched >= words:
                return
            assert not sb.errors, f"{what}: {sb.errors[0]}"
            await Timer(16 * self.rf_ps, "ps")
        raise AssertionError(f"{what}: {sb.matched} of {words} words of the stream arrived")
