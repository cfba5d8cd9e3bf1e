"""acg_top acquisition throughput: the correlator's busy fraction over jobs whose samples are
already in the buffer (acquisition page, "Throughput and busy fraction").

Four GPS L1 C/A satellites with their whole 1,023-chip codes on RF port 0, played fast (3 ns
per sample, nominal core and bus clocks) and then silent, so that every job finds its samples
written and none is overwritten. Four jobs published at once, each dwell about 5 ms of band
samples: 2x rate with one code (16 x 128 samples coherent, 5 non-coherent: half the
sensitivity dwell), 2x rate with two codes, 4x rate (10 non-coherent) and 1x rate (8 blocks
coherent, 5 non-coherent). Every job-done record equals the model's (the two cycle fields are outside
the bit-exact contract); the sums of the records' cycle fields equal ACQ_CYC_MAC and
ACQ_CYC_JOB, and the running cycles are N T per dwell (one cycle per data window).

Prints `FIGURE acq_busy <ACQ_CYC_MAC / ACQ_CYC_JOB in %> % target >=90`."""

import pyuvm

import acg_model
from acg_model import acq as macq
from acg_model import acq_records as mrec

from env.top.top_acq_base import TopAcqTestBase
from env.top.top_track_base import PRNS

JOB_N0 = 256
TAPS = 128
BUSY_TARGET = 90.0


@pyuvm.test()
class TopAcqBusyTest(TopAcqTestBase):
    CODE_LEN = 1023
    POOL = ()
    BLOCK_SAMPLES = 22_000
    SEED = 75
    WATCHDOG_CYCLES = 2_000_000

    def code(self, k: int):
        return macq.CodeDesc.lfsr(acg_model.gps_ca_gen_cfg(PRNS[k]))

    def jobs(self) -> list:
        spare = [macq.CodeDesc() for _ in range(4)]
        plan = [  # (rate, groups, ncoh, ncnc, codes)
            (1, 0, 16, 5, [0]), (1, 1, 16, 5, [1, 2]), (2, 0, 16, 10, [3]), (0, 0, 8, 5, [0])]
        descs = []
        for k, (rate, groups, ncoh, ncnc, codes) in enumerate(plan):
            chosen = [self.code(c) for c in codes]
            h = (self.acq_cfg.S >> groups) * TAPS
            descs.append(self.descriptor(PRNS[codes[0]], tag=0x30 + k, n0=JOB_N0,
                                         handover=False, rate=rate, groups=groups, ncoh=ncoh,
                                         ncnc=ncnc, phase_count=h, rho_chip=0, rho_frac=0,
                                         codes=chosen + spare[len(chosen):]))
        return descs

    def last_sample(self, desc) -> int:
        a = 4 >> int(desc.rate)
        return JOB_N0 + a * (int(desc.ncoh) * int(desc.ncnc) * TAPS + TAPS - 1)

    async def run_body(self):
        await self.set_up_acq(macq.HoTemplate())
        await self.start_stream()
        descs = self.jobs()
        await self.wait_written(max(self.last_sample(d) for d in descs) + 64)
        await self.play_task
        models = [self.predict(d) for d in descs]
        for desc in descs:
            self.acq_host.place(desc)
        await self.acq_host.publish()
        got = await self.wait_job_records(len(descs), limit_us=4_000)
        mac = job = 0
        for rec, desc, model in zip(got, descs, models):
            self.compare_job(rec, model, f"tag {desc.tag:#x}")
            fields = mrec.decode_job_done(rec)
            mac += fields.mac_cycles
            job += fields.job_cycles
            self.report(f"acq busy: tag {desc.tag:#x} rate {desc.rate} groups {desc.groups} "
                        f"N {desc.N}: correlator {fields.mac_cycles} of {fields.job_cycles} "
                        f"job cycles")
        counters = await self.acq_host.counters()
        assert counters["cyc_mac"] == mac and counters["cyc_job"] == job, \
            f"ACQ_CYC_MAC {counters['cyc_mac']}, ACQ_CYC_JOB {counters['cyc_job']}; the " \
            f"job-done records give {mac} and {job}"
        assert counters["jobs_done"] == len(descs), f"ACQ_JOBS_DONE {counters['jobs_done']}"
        # The correlator forms S T products in every cycle it runs, one cycle per data window:
        # N T running cycles per dwell.
        windows = sum(int(d.N) * TAPS for d in descs)
        assert mac == windows, f"correlator running cycles {mac}, the jobs have {windows} " \
            "data windows"
        busy = 100.0 * counters["cyc_mac"] / max(1, counters["cyc_job"])
        self.report(f"FIGURE acq_busy {busy:.1f} % target >={BUSY_TARGET:.0f}")
        assert busy >= BUSY_TARGET, f"correlator busy {busy:.1f} % of the job cycles"
        await self.drain()
