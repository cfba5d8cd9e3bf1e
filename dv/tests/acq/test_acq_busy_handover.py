"""Acquisition, throughput of handover jobs: back-to-back jobs with handover set on a strong
satellite, each detecting it, running its confirmation dwell and handing it over to the lowest
free channel of the pool through the scheduler stand-ins (quick answers), published at once on
samples already in the buffer, with the map port free (no map dump: a handover job needs no
map).

Each job searches as many codes as keep H hypotheses per code at least one code period (the
satellite's code and codes of no satellite; four on the handset, one on the wearable), so that
the filling of the code chains is short (about C T / 8 cycles with C = S / G sections), with
one coherent interval of P + 1 blocks or more (longer than a dump: no copy interlock) that
covers H hypotheses plus one code period, the shortest dwell a confirmation allows (9 blocks
on the handset, 4 on the wearable: shorter than the dwells that the unit page gives as
reaching 90 % against the front end's prefill between two dwells). A confirmation dwell is
part of its job (unit page, "Throughput and busy fraction"), so a job's correlator time is
two dwells. Every job-done record and every handover command must equal the model's with the
channel states carried from job to job; ACQ_CYC_MAC must be 2 N T per job and the registers
the sums of the records' cycle fields; the busy fraction ACQ_CYC_MAC / ACQ_CYC_JOB must reach
the unit page's 90 % target, printed as `FIGURE acq_busy_handover_<configuration> <v> % target
>=90` (the moonshot, 98 %, is logged)."""

import pyuvm
from cocotb.triggers import ClockCycles

from env.acq import acq_regmap as rm
from env.acq import acq_stim as st
from env.acq.acq_ho_corner_base import CODE_LEN, HANDED_OVER, AcqHoCornerBase

BUSY_TARGET = 90.0
PRIO = 3


@pyuvm.test()
class AcqBusyHandoverTest(AcqHoCornerBase):
    SEED = 7331
    WATCHDOG_CYCLES = 1_500_000

    def busy_desc(self, tag: int, start_idx: int):
        """A handover job on the satellite's code (group 0) and absent codes, at 1x (one chip
        per correlator sample), one code period of hypotheses."""
        acq = self.acq
        groups = self.groups
        blocks = -(-(acq.H(groups) + CODE_LEN) // acq.T)
        ncoh = max(blocks, acq.P + 1)
        codes = [self.code] + self.absent[:(1 << groups) - 1]
        desc = st.random_desc(self.rng, acq, tag=tag, codes=codes,
                              band_len=self.band_len, rate=0, groups=groups, handover=1,
                              thr=64, phase_count=CODE_LEN, ncoh=ncoh, ncnc=1, map_dump=0,
                              prio=PRIO, dopp_hz=self.SAT_DOPPLER_HZ,
                              dopp_step=st.carrier_word(500.0), start_idx=start_idx)
        assert start_idx + self.dwell_span2(desc) <= self.band_len, \
            f"job {tag}: its dwells pass the {self.band_len} samples played"
        return desc

    async def run_body(self):
        nc = self.acq.num_channels
        await self.setup_handover(pool=(1 << min(nc, 32)) - 1)
        self.absent = [st.lfsr_code(self.rng, CODE_LEN) for _ in range(self.acq.Gmax - 1)]
        self.groups = max(g for g in range(self.acq.log2_gmax + 1)
                          if self.acq.H(g) >= CODE_LEN)
        self.sink.set_stall(0)
        self.ho.load_states({})
        self.ho.set_delays(ready=0, answer=2, grant=20)
        await ClockCycles(self.dut.clk_o, 4)
        jobs = min(nc - 2, 10)
        span = self.dwell_span2(self.busy_desc(0, 0))
        chans = self.channels({})
        descs = []
        for k in range(jobs):
            start = self.rng.randrange(64, self.band_len - span) // 4 * 4
            desc = self.busy_desc(0x20 + k, start)
            result = self.expect_job(desc, chans, note=f"handover job {k}",
                                     want_status=HANDED_OVER, want_chan=k)
            chans = self.channels(self.after(result))
            descs.append(desc)
        await self.publish()
        await self.wait_jobs(limit_cycles=400_000)
        await self.wait_for(f"{jobs} first slot grants",
                            lambda: int(self.dut.ho_grant_count_o.value) >= jobs, 5_000, step=8)
        taken = [it.chan for it in self.taken()]
        assert taken == list(range(jobs)), f"handover commands taken for channels {taken}"
        await self.final_checks()
        cyc_job = await self.regs.read(rm.CYC_JOB)
        cyc_mac = await self.regs.read(rm.CYC_MAC)
        windows = sum(2 * int(d.N) * self.acq.T for d in descs)
        assert cyc_mac == windows, \
            f"ACQ_CYC_MAC {cyc_mac}: the {jobs} jobs' detection and confirmation dwells have " \
            f"{windows} data windows"
        busy = 100.0 * cyc_mac / cyc_job
        self.logger.info(f"{jobs} handover jobs of two {int(descs[0].N)}-block dwells with "
                         f"{1 << self.groups} codes: correlator {cyc_mac} of {cyc_job} job cycles; "
                         f"moonshot 98 %")
        self.logger.info(f"FIGURE acq_busy_handover_{self.cfg_name} {busy:.1f} % target "
                         f">={BUSY_TARGET:.0f}")
        assert busy >= BUSY_TARGET, f"busy fraction of handover jobs {busy:.1f} % ({cyc_mac} " \
            f"running cycles of {cyc_job} job cycles), target {BUSY_TARGET:.0f} %"
