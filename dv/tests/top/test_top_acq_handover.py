"""acg_top acquisition and handover, end to end: four GPS L1 C/A satellites (127-chip codes,
data bits, noise, 2-bit port codes) on RF port 0; one job per satellite through the
descriptor ring in system memory (2x rate, the satellite's code with three codes of
satellites not in the sky, confirmation and handover), published one after the other. For
each job: the job-done record on the correlation-map ring equals the model's
(acg_model.acq.run_job with the pool and channel states the host set), its peak 0 has code 0
and lies within half a chip and one bin of the independent float search's best hypothesis on
the same band samples and codes (acg_indep), ACQ_LAST names the job and its channel, the
job-done interrupt rises (and is cleared), and ACQ_HO_LATENCY is read once the channel's first
record has come (the register is written at its first slot grant). The handed-over channels
(the lowest idle pool channels, in job order) track with the template's closed loop: every
epoch record equals the model's records of the channel started on the model's handover
values, with run generation 1, and the channels read ChanRunning.

Prints `FIGURE acq_handover_latency <worst> cycles target <=<one epoch + 200>`: the epoch of
this test is one 127-chip period (508 band samples) in core cycles at the test's clocks."""

import pyuvm
from cocotb.utils import get_sim_time

from acg_indep import gps_ca_code
from acg_indep import search as float_search
from acg_model import acq as macq

from env.regs import regmap as rm
from env.acq import acq_regmap as arm
from env.top.top_acq_base import (ABSENT_PRNS, ACQ_A, BIN_HZ, CHAN_STARTING, NCNC, NCOH, T_TAPS,
                              TopAcqTestBase)
from env.top.top_track_base import PRNS

CHAN_RUNNING = 2


@pyuvm.test()
class TopAcqHandoverTest(TopAcqTestBase):
    SEED = 71
    FIGURE = "acq_handover_latency"
    LATENCY_TEXT = "ACQ_HO_LATENCY"

    def float_best(self, prn: int, n0: int) -> dict:
        bins = [(b - 4) * BIN_HZ for b in range(8)]
        codes = [gps_ca_code(p)[:self.CODE_LEN] for p in (prn, *ABSENT_PRNS)]
        ref = float_search(self.samples, self.BAND_HZ, codes, 1.023e6, bins, NCOH * T_TAPS,
                           NCNC, start=n0, presum=ACQ_A, phase0=0.0,
                           n_hyp=ACQ_A * self.CODE_LEN)
        return ref.best()

    async def run_body(self):
        await self.set_up_acq(macq.HoTemplate(epoch_periods=1, loop_closed=int(self.CLOSED)))
        # Interrupt levels before the set-up come from the random initial state.
        t_setup = get_sim_time("ps")
        await self.start_stream()
        await self.wait_written(self.JOB_N0 + self.dwell_samples() + 64)
        handed = []
        for k in range(self.SATS):
            prn = PRNS[k]
            tag = 0x10 + k
            desc = self.descriptor(prn, tag=tag, n0=self.JOB_N0)
            model = self.predict(desc)
            assert model.status == macq.AcqStatus.HANDED_OVER, \
                f"scenario: the model does not hand PRN {prn} over ({model.status.name})"
            await self.acq_host.submit(desc)
            got = (await self.wait_job_records(k + 1))[k]
            self.compare_job(got, model, f"tag {tag:#x} (PRN {prn})")
            best = self.float_best(prn, self.JOB_N0)
            peak = model.job_done.peaks[0]
            half_chip = abs(peak.h - best["hyp"]) <= 1 or \
                abs(peak.h - best["hyp"]) >= ACQ_A * self.CODE_LEN - 1
            assert peak.g == best["code"] == 0 and half_chip and abs(peak.b - best["bin"]) <= 1, \
                f"PRN {prn}: peak 0 (code {peak.g}, h {peak.h}, bin {peak.b}) against the " \
                f"float search's best (code {best['code']}, h {best['hyp']}, bin " \
                f"{best['bin']}, ratio {best['ratio']:.2f})"
            ho = model.handover
            gen = (self.host.gen.get(ho.chan, 0) + 1) % 16
            self.chan_states[ho.chan] = CHAN_STARTING
            self.expect_run(ho, gen)
            handed.append(ho.chan)
            last = arm.last_fields(await self.env.regs.read(arm.LAST))
            assert last == {"tag": tag, "status": int(macq.AcqStatus.HANDED_OVER),
                            "ho_chan": ho.chan}, f"ACQ_LAST {last} after tag {tag:#x}"
            assert self.env.irq.level("irq_job_done") == 1, "job-done interrupt not raised"
            await self.env.regs.write(rm.IRQ_STATUS, rm.IRQ_JOB_DONE)
            latency = await self.handover_latency(ho.chan, gen)
            self.latencies.append(latency)
            self.report(f"acq handover: PRN {prn} tag {tag:#x} -> channel {ho.chan}, start "
                        f"{ho.start['start_idx']}, peak h {peak.h} bin {peak.b} (float h "
                        f"{best['hyp']} bin {best['bin']}), {self.LATENCY_TEXT} {latency} cycles")
        assert handed == sorted(self.POOL)[:self.SATS], f"channels taken {handed}"
        await self.wait_records()
        for chan in handed:
            state = await self.host.chan_state(chan)
            assert state == CHAN_RUNNING, f"channel {chan}: state {state}, not running"
        counters = await self.acq_host.counters()
        assert counters["jobs_done"] == self.SATS, f"ACQ_JOBS_DONE {counters['jobs_done']}"
        rises = sum(1 for name, level, t in self.env.irq.history
                    if name == "irq_job_done" and level == 1 and t >= t_setup)
        assert rises == self.SATS, f"job-done interrupt rose {rises} times for {self.SATS} jobs"
        target = self.epoch_cycles + 200
        worst = max(self.latencies)
        self.report(f"FIGURE {self.FIGURE} {worst} cycles target <={target}")
        assert worst <= target, f"handover latency {worst} cycles, target {target}"
