"""Acquisition, random jobs over the whole field ranges: rates, code groups, LFSR and memory codes
(32 chips up to K / G, with BOC), code rates up to CodeRateMax, replica phases anywhere in the
code, Doppler centre and step of either sign and large magnitude, requantizer thresholds from 0
(one-bit data) to above every value, map shifts 0 to 31, detection thresholds 0 and 0xFFFF,
phase counts 1 and H, bypass jobs with one block per interval (each coherent value is one
block's mixed partial correlation), and jobs on the signal with long intervals or many of them
and no map shift, so that 16-bit amplitude map values saturate, and on the handset 16-bit
complex values too (checked in the model's records before the run). Every record bit-exact against the model."""

import pyuvm

from acg_model import acq_records as mrec
from acg_model.acq_desc import CODE_DESC_MAX

from env.acq import acq_stim as st
from env.acq.acq_test_base import MCODE_BASE, AcqTestBase

CODE_RATE_MAX = 0xA000_0000


@pyuvm.test()
class AcqRandomTest(AcqTestBase):
    SEED = 5818
    REQUIRE_SATURATION = True  # the fixed seed's jobs reach the 16-bit map limits

    def random_code(self, g_max_len: int, k: int):
        rng = self.rng
        length = rng.choice((32, rng.randint(33, 255), rng.randint(256, g_max_len), g_max_len))
        boc = int(rng.random() < 0.2)
        if rng.random() < 0.4:
            return st.memory_code(rng, self.mem, MCODE_BASE + 0x800 * k, length, boc_en=boc)
        code = st.lfsr_code(rng, min(length, 16383))
        if code.code_len > (1 << code.lfsr_a_len) - 1:
            code.lfsr_a_len = code.lfsr_b_len = 14
        code.boc_en = boc
        return code

    async def run_body(self):
        rng = self.rng
        acq = self.acq
        wearable = self.cfg_name == "wearable"
        band_len = 15_000 if wearable else 40_000
        jobs = 16 if wearable else 6
        base_codes = [st.lfsr_code(rng, rng.randint(32, 255)) for _ in range(2)]
        sats = [dict(chips=st.code_chips(c), code_phase_chips=rng.uniform(0, int(c.code_len)),
                     doppler_hz=rng.uniform(-2000, 2000), amplitude=2.0) for c in base_codes]
        await self.play_signal(sats, band_len, scale=2.0)
        await self.enable_queue(log2_size=5)
        descs = []
        for k in range(jobs):
            groups = rng.randrange(acq.log2_gmax + 1)
            G = 1 << groups
            codes = [self.random_code(min(acq.K // G, 2000), 4 * k + g) for g in range(G)]
            if rng.random() < 0.5:
                codes[0] = base_codes[k % 2]
            fields = dict(
                rate=rng.randrange(3), groups=groups,
                qthr=rng.choice((0, rng.randrange(1, 400), 0xFFFF)),
                map_shift=rng.choice((0, rng.randrange(32), 31)),
                thr=rng.choice((0, rng.randrange(1, 400), 0xFFFF)),
                phase_count=rng.choice((1, rng.randint(1, acq.H(groups)), acq.H(groups))),
                dopp_centre=rng.randrange(1 << 32) if rng.random() < 0.3 else
                st.carrier_word(sats[k % 2]["doppler_hz"]),
                dopp_step=rng.randrange(1 << 32) if rng.random() < 0.3 else
                st.carrier_word(rng.choice((-1500.0, 125.0, 3000.0))),
                code_rate=rng.choice((st.code_rate_word(), rng.randint(1, CODE_RATE_MAX),
                                      CODE_RATE_MAX)),
                prio=rng.randrange(8))
            sat = sats[k % 2]
            on_signal = dict(dopp_centre=st.carrier_word(sat["doppler_hz"]),
                             dopp_step=st.carrier_word(60.0), qthr=1, rate=2,
                             code_rate=st.code_rate_word(sat["doppler_hz"]))
            if k % 5 == 4:
                fields.update(bypass=1, ncoh=1, ncnc=rng.randint(1, 3))
            elif k % 5 == 3:
                # Long coherent intervals on the signal: 16-bit complex values saturate.
                fields.update(on_signal, bypass=1, ncoh=rng.randint(70, 90), ncnc=1,
                              map_shift=0)
                codes[0] = base_codes[k % 2]
            elif k % 5 == 2:
                # Many intervals on the signal without a shift: 16-bit amplitudes saturate.
                fields.update(on_signal, ncoh=24, ncnc=9, map_shift=0)
                codes[0] = base_codes[k % 2]
            desc = st.random_desc(rng, acq, tag=k + 1, codes=codes, band_len=band_len, **fields)
            desc.rho_chip = rng.randrange(min(int(c.code_len) for c in codes))
            assert len(desc.codes) == CODE_DESC_MAX
            descs.append(desc)
        exps = await self.submit(descs, note="random")
        refused = [e.tag for e in exps if e.status >= 16]
        assert not refused, f"the model refuses random jobs {refused}: the test draws legal ones"
        saturated = {"complex": 0, "amplitude": 0}
        for exp in exps:
            for rec in exp.records[:-1]:
                head, values = mrec.map_record_values(rec, acq)
                if head["fmt"] == 1:
                    saturated["complex"] += int((abs(values) == 0x7FFF).sum())
                else:
                    saturated["amplitude"] += int((values == 0xFFFF).sum())
        # The wearable's 3-bit samples and 64 taps stay below the complex limit in these dwells.
        wanted = ("amplitude",) if wearable else ("amplitude", "complex")
        assert not self.REQUIRE_SATURATION or all(saturated[k] for k in wanted), f"saturated map values in the expected " \
            f"records: {saturated} ({', '.join(wanted)} wanted)"
        await self.wait_jobs(limit_cycles=1_500_000)
        await self.final_checks()
