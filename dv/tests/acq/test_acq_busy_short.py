"""Acquisition, throughput of short jobs: many jobs of a few blocks each, of every priority,
published at once on samples already in the buffer, with the map port free (no map dump), so
that the queue, the descriptor fetch, the checks, the code loads and the job-done records have
to keep up with jobs that each take the correlator for only a few block times.

The jobs are short, yet clear of the waits the unit page ("Throughput and busy fraction")
lets a design have for reasons other than a dwell's length: every coherent interval is longer
than a dump (ncoh > P + 1 blocks: the copy interlock never waits), and the code groups are
drawn so that the filling of the code chains (about C T / 8 cycles per dwell) stays within 7 %
of each job. The rest of the front end's prefill between two dwells (the data register, about
T cycles) is not hidden behind such dwells: the page states the busy fraction a dwell of N
blocks can reach with it, and the jobs here (wearable 3 to 10 blocks) are shorter than the
page's 90 % length on the wearable. One or two intervals per job, random code groups and
rates, priorities 0 to 7 (some equal). Every record must equal the model's; ACQ_CYC_MAC must
be the jobs' N T and the registers the sums of the records' cycle fields; the busy fraction
ACQ_CYC_MAC / ACQ_CYC_JOB must reach the unit page's 90 % target, printed as
`FIGURE acq_busy_short_<configuration> <v> % target >=90` (the moonshot, 98 %, is logged)."""

import pyuvm

from env.acq import acq_regmap as rm
from env.acq import acq_stim as st
from env.acq.acq_test_base import AcqTestBase

BUSY_TARGET = 90.0
# The share of each job that the filling of its code chains (C T / 8 cycles) may not exceed.
SPEC_BOUND = 0.93
JOBS = 24


@pyuvm.test()
class AcqBusyShortTest(AcqTestBase):
    SEED = 7213
    WATCHDOG_CYCLES = 1_500_000

    def prefill_cycles(self, groups: int) -> int:
        """The filling of a dwell's code chains: about C T / 8 cycles for C = S / G sections."""
        return (self.acq.S >> groups) * self.acq.T // 8

    def short_desc(self, tag: int, codes: list, band_len: int, dopp_hz: float):
        """A short job: ncoh of P + 2 .. P + 4 blocks, one or two intervals, redrawn until the
        filling of its code chains leaves the correlator at least SPEC_BOUND of the job."""
        rng = self.rng
        acq = self.acq
        while True:
            groups = rng.randint(0, acq.log2_gmax)
            ncoh = rng.randint(acq.P + 2, acq.P + 4)
            ncnc = rng.randint(1, 2)
            rate = rng.randrange(3)
            run = ncoh * ncnc * acq.T
            if run < SPEC_BOUND * (run + self.prefill_cycles(groups)):
                continue
            desc = st.random_desc(rng, acq, tag=tag, codes=codes, band_len=band_len,
                                  rate=rate, groups=groups, ncoh=ncoh, ncnc=ncnc,
                                  prio=rng.randrange(8), map_dump=0, dopp_hz=dopp_hz)
            if desc.start_idx + st.dwell_span(acq, desc) <= band_len:
                return desc

    async def run_body(self):
        acq = self.acq
        band_len = 15_000 if self.cfg_name == "wearable" else 40_000
        codes, sats = await self.play_code_sats(band_len)
        await self.enable_queue(log2_size=5)
        descs = [self.short_desc(0x40 + k, codes, band_len, sats[0]["doppler_hz"])
                 for k in range(JOBS)]
        prios = sorted({int(d.prio) for d in descs})
        assert len(prios) >= 4, f"stimulus: priorities {prios} (several expected)"
        await self.submit(descs, note="short job")
        await self.wait_jobs(limit_cycles=600_000)
        await self.final_checks()
        cyc_job = await self.regs.read(rm.CYC_JOB)
        cyc_mac = await self.regs.read(rm.CYC_MAC)
        windows = sum(int(d.N) * acq.T for d in descs)
        assert cyc_mac == windows, \
            f"ACQ_CYC_MAC {cyc_mac}: the {len(descs)} jobs have {windows} data windows"
        bound = windows / sum(int(d.N) * acq.T + self.prefill_cycles(int(d.groups))
                              for d in descs)
        for d in descs:
            rec = self.sb.job_records[int(d.tag)][-1]
            self.logger.info(f"tag {int(d.tag):#04x} priority {int(d.prio)} rate {int(d.rate)} "
                             f"groups {int(d.groups)} N {int(d.N)}: correlator {rec.mac_cycles} "
                             f"of {rec.job_cycles} job cycles")
        busy = 100.0 * cyc_mac / cyc_job
        self.logger.info(f"{len(descs)} short jobs of {min(int(d.N) for d in descs)} to "
                         f"{max(int(d.N) for d in descs)} blocks, priorities {prios}: "
                         f"correlator {cyc_mac} of {cyc_job} job cycles; the code chains' "
                         f"filling alone would leave {100 * bound:.1f} %; moonshot 98 %")
        self.logger.info(f"FIGURE acq_busy_short_{self.cfg_name} {busy:.1f} % target "
                         f">={BUSY_TARGET:.0f}")
        assert busy >= BUSY_TARGET, f"busy fraction of short jobs {busy:.1f} % ({cyc_mac} " \
            f"running cycles of {cyc_job} job cycles), target {BUSY_TARGET:.0f} %"
