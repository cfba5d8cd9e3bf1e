"""acg_frontend sample path against the model, bit-exactly: unpacking of both formats, the
polyphase filter and decimation, rounding and saturation, pulse blanking, the histogram windows
and the start tag, on one band fed by one port.

Plusargs (defaults in brackets): +port [0] +band [0] +fmt [0] +decim [0] (decim_e code)
+shift [8] +blank_thr [0] +blank_win [0] +hist_win [0] +samples [8000] +seed [1]
+stim [composite] (composite, uniform, pulses) +code_bits [the port width] +gap [0] (probability
that a cycle carries no sample).
"""

import cocotb
import numpy as np
import pyuvm

from env.fe.fe_test_base import FeTestBase, decim_factor, fe_args
from env.rf.rf_stimulus import codes_of


def arg(name, default):
    return int(cocotb.plusargs.get(name, default))


@pyuvm.test()
class FeStreamTest(FeTestBase):
    """One band stream: words, blanking count, histogram, start tag and decimation factor."""

    WATCHDOG_CYCLES = 3_000_000

    async def run_body(self):
        port, band = arg("port", 0), arg("band", 0)
        fe = fe_args(fmt=arg("fmt", 0), decim=arg("decim", 0), shift=arg("shift", 8),
                     blank_thr=arg("blank_thr", 0), blank_win=arg("blank_win", 0),
                     hist_win=arg("hist_win", 0))
        n = arg("samples", 8000)
        seed = arg("seed", 1)
        port_bits = self.cfg["port_sample_bits"]
        code_bits = arg("code_bits", 4 if fe["fmt"] else 2)
        i_codes, q_codes = codes_of(cocotb.plusargs.get("stim", "composite"), seed, n,
                                    code_bits, port_bits)
        gap = float(cocotb.plusargs.get("gap", 0))
        valid = None
        if gap > 0:
            valid = np.random.default_rng(seed + 1).random(n) >= gap
        model = await self.start_and_play(band, port, fe, i_codes, q_codes, valid)
        await self.drain()
        stat = self.fe.stat(port)
        d = decim_factor(fe["decim"])
        assert self.fe.evt(band).running, "band stopped"
        assert self.fe.decim(band) == d, f"band_decim {self.fe.decim(band)}, D = {d}"
        assert not stat.fifo_overflow and stat.drop_count == 0, "unexpected FIFO overflow"
        assert stat.blank_count == model.blank_count, \
            f"blank count {stat.blank_count}, model {model.blank_count}"
        assert stat.hist_seq == len(model.hist_i), \
            f"histogram sequence {stat.hist_seq}, model {len(model.hist_i)} windows"
        if model.hist_i:
            assert stat.hist_i == model.hist_i[-1], f"hist I {stat.hist_i} != {model.hist_i[-1]}"
            assert stat.hist_q == model.hist_q[-1], f"hist Q {stat.hist_q} != {model.hist_q[-1]}"
        assert len(model.words) > 0, "the stimulus produced no word"
