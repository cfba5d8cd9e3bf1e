"""Acquisition, descriptor checks: one descriptor failing each check of the unit page in turn
(rate 3; groups above log2 Gmax; bypass with handover; a band beyond num_bands; ncoh or ncnc
0; phase count 0 or above H; per used code description: code length below 32 or above K/G, a
code rate of 0 or above CodeRateMax, rho_chip at or above the code length, an LFSR length
outside 2..14, a memory-code address not 16-byte aligned or whose bytes pass 2^40), and
descriptors failing several checks (the first in the order gives the status), between legal
jobs. A refused descriptor is not executed: its job-done record comes at once with the status,
no sample is read and no memory code is fetched for it, and ACQ_JOBS_REFUSED counts it; the
legal jobs around it complete as the model says. An illegal field in an unused code
description does not refuse a descriptor."""

import copy

import pyuvm

from acg_model.acq_desc import AcqStatus, check_descriptor

from env.acq import acq_regmap as rm
from env.acq import acq_stim as st
from env.acq.acq_test_base import MCODE_BASE, AcqTestBase


def desc_text(desc) -> str:
    c = desc.codes[0]
    return (f"rate {desc.rate}, groups {desc.groups}, ncoh {desc.ncoh}, ncnc {desc.ncnc}, "
            f"phase_count {desc.phase_count}, code_rate {desc.code_rate:#x}, rho_chip "
            f"{desc.rho_chip}, code 0: source {c.code_src}, length {c.code_len}, LFSR lengths "
            f"{c.lfsr_a_len}/{c.lfsr_b_len}, address {c.mcode_addr:#x}")


@pyuvm.test()
class AcqBadDescTest(AcqTestBase):
    SEED = 4606

    async def run_body(self):
        rng = self.rng
        acq = self.acq
        band_len = 10_000
        code = st.lfsr_code(rng, 100)
        mcode = st.memory_code(rng, self.mem, MCODE_BASE, 64)
        i, q = st.random_band(rng, band_len, self.cfg["sbuf_comp_bits"])
        await self.load_band(0, i, q)
        await self.enable_queue(log2_size=5)
        base = st.random_desc(rng, acq, tag=0, codes=[code], band_len=band_len, ncoh=2, ncnc=1,
                              rate=1)
        H = acq.H(0)
        K = acq.K
        bad = []

        def case(status, **fields):
            desc = copy.deepcopy(base)
            codes = fields.pop("codes", None)
            if codes is not None:
                desc.codes = codes + desc.codes[len(codes):]
            for name, value in fields.items():
                setattr(desc, name, value)
            bad.append((status, desc))

        def code_with(src=None, **fields):
            c = copy.deepcopy(src or code)
            for name, value in fields.items():
                setattr(c, name, value)
            return c

        S = AcqStatus
        case(S.BAD_RATE, rate=3)
        case(S.BAD_MODE, groups=acq.log2_gmax + 1)
        case(S.BAD_MODE, bypass=1, handover=1)
        if acq.num_bands < 2:
            case(S.BAD_BAND, band=acq.num_bands)
        case(S.BAD_COUNT, ncoh=0)
        case(S.BAD_COUNT, ncnc=0)
        case(S.BAD_RANGE, phase_count=0)
        case(S.BAD_RANGE, phase_count=H + 1)
        case(S.BAD_CODE, codes=[code_with(code_len=31)], rho_chip=0)
        # Above K / G with the most code groups (K / Gmax fits the 14-bit field).
        gmax = acq.Gmax
        case(S.BAD_CODE, groups=acq.log2_gmax, phase_count=1,
             codes=[code_with(code_len=K // gmax + 1, lfsr_a_len=14, lfsr_b_len=14)] * gmax)
        case(S.BAD_CODE, code_rate=0)
        case(S.BAD_CODE, code_rate=0xA000_0001)
        case(S.BAD_CODE, rho_chip=100)
        case(S.BAD_CODE, codes=[code_with(lfsr_a_len=1)])
        case(S.BAD_CODE, codes=[code_with(lfsr_b_len=15)])
        case(S.BAD_CODE, codes=[code_with(mcode, mcode_addr=MCODE_BASE + 8)])
        case(S.BAD_CODE, codes=[code_with(mcode, mcode_addr=(1 << 40) - 16, code_len=200)])
        # Several failures: the first check in the order decides.
        case(S.BAD_RATE, rate=3, ncoh=0, phase_count=0)
        case(S.BAD_COUNT, ncnc=0, phase_count=H + 5, code_rate=0)
        case(S.BAD_RANGE, phase_count=0, codes=[code_with(code_len=20)], rho_chip=0)
        # The second code description is used only with G >= 2.
        good_unused = copy.deepcopy(base)
        good_unused.codes[1] = code_with(code_len=5, lfsr_a_len=0)
        # Expected statuses come from the model; where it disagrees with the unit page the
        # case is left out of the run and the test fails at the end.
        model_gaps = []
        for status, desc in list(bad):
            got = check_descriptor(desc, acq)
            if got != status:
                model_gaps.append(f"the model gives {got!r} for a descriptor that the unit page "
                                  f"refuses with {status!r} ({desc_text(desc)})")
                bad.remove((status, desc))
        assert check_descriptor(good_unused, acq) is None
        jobs = []
        tag = 1
        for k, (status, desc) in enumerate(bad):
            desc.tag = tag
            tag += 1
            jobs.append(desc)
            if k % 6 == 5:
                good = copy.deepcopy(base)
                good.tag = tag
                tag += 1
                jobs.append(good)
        good_unused.tag = tag
        jobs.append(good_unused)
        bursts_before = int(self.dut.acq_bursts_o.value)
        # Refused descriptors alone: nothing may be read from the band or from memory codes.
        only_bad = [d for d in jobs[:5] if check_descriptor(d, acq) is not None]
        await self.submit(only_bad, note="refused")
        await self.wait_jobs(limit_cycles=20_000)
        assert int(self.dut.acq_bursts_o.value) == bursts_before, \
            "the band was read for refused descriptors"
        await self.submit(jobs[len(only_bad):], note="checks")
        await self.wait_jobs(limit_cycles=400_000)
        await self.final_checks()
        ring_hi = self.ring_base + self.ring_size * 128
        stray = [it for it in self.memory.served if not self.ring_base <= it.addr < ring_hi]
        assert not stray, f"{stray[0]}: a memory-code read, though no accepted job has one"
        assert self.sb.jobs_compared == len(jobs)
        last = rm.last_fields(await self.regs.read(rm.LAST))
        assert last["tag"] == self.sb.job_order[-1], f"ACQ_LAST {last}, last tag " \
            f"{self.sb.job_order[-1]}"
        assert not model_gaps, "; ".join(model_gaps)
