"""acg_frontend AGC histogram: double bank and sequence number. While samples stream, every new
sequence number s must come with the readable bank of window s - 1 of the model, complete;
while the host holds the bank it must not change, windows keep counting, and after the release
the bank follows again.

Plusargs: +hist_win [0] (2^(8+n) samples per window) +fmt [1 on 4-bit ports].
"""

import cocotb
import pyuvm
from cocotb.triggers import Timer

from env.fe.fe_test_base import FeTestBase, fe_args
from env.rf.rf_stimulus import uniform_codes


@pyuvm.test()
class FeHistTest(FeTestBase):
    """Bank contents per sequence number, with a hold in the middle."""

    WATCHDOG_CYCLES = 4_000_000

    async def run_body(self):
        hist_win = int(cocotb.plusargs.get("hist_win", 0))
        port_bits = self.cfg["port_sample_bits"]
        fmt = int(cocotb.plusargs.get("fmt", int(port_bits == 4)))
        window = 1 << (8 + hist_win)
        n_windows = 12
        n = window * n_windows + window // 2
        i_codes, q_codes = uniform_codes(7, n, 4 if fmt else 2, port_bits)
        fe = fe_args(fmt=fmt, decim=1, hist_win=hist_win)
        model = await self.start_and_play(0, 0, fe, i_codes, q_codes, wait_done=False)
        assert len(model.hist_i) == n_windows
        checked = set()
        held_bank = None
        held_at = None
        held_samples = 0
        step_ps = self.rf_ps * max(16, window // 16)
        polls = 0
        while polls < 40 * n_windows * 16:
            polls += 1
            await Timer(step_ps, "ps")
            stat = self.fe.stat(0)
            seq = stat.hist_seq
            if held_bank is not None:
                assert (stat.hist_i, stat.hist_q) == held_bank, \
                    f"held bank changed at sequence {seq}"
                # Release after three windows' worth of samples.
                if self.player.played(0) >= held_samples + 3 * window:
                    assert seq >= held_at + 3, \
                        f"sequence {seq} did not count the windows completed while held"
                    await self.fe.set_hold(0, False)
                    held_bank = None
                continue
            if seq == 0 or seq > n_windows:
                assert seq <= n_windows, f"sequence {seq} beyond {n_windows} windows"
                continue
            assert stat.hist_i == model.hist_i[seq - 1], f"I bank of window {seq - 1} differs"
            assert stat.hist_q == model.hist_q[seq - 1], f"Q bank of window {seq - 1} differs"
            checked.add(seq)
            if seq == 4 and held_at is None:
                await self.fe.set_hold(0, True)
                await Timer(self.rf_ps * 8, "ps")
                stat = self.fe.stat(0)
                held_bank = (stat.hist_i, stat.hist_q)
                held_at = stat.hist_seq
                held_samples = self.player.played(0)
            if self.player.done(0) and seq == n_windows:
                break
        await self.drain()
        stat = self.fe.stat(0)
        assert held_at is not None, "the hold was never exercised"
        assert stat.hist_seq == n_windows, f"final sequence {stat.hist_seq}, model {n_windows}"
        assert stat.hist_i == model.hist_i[-1] and stat.hist_q == model.hist_q[-1]
        assert len(checked) >= 4, f"only windows {sorted(checked)} were seen"
