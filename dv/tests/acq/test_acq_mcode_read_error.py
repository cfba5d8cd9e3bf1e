"""Acquisition, memory-code read errors: while a long LFSR job runs, the code load of the next
job (a memory code) answers SLVERR, and in a second round DECERR on its first beat. The queue
stops, ACQ_ERR_ADDR holds the address of the failing code read (within the code's bytes),
ACQ_ERR_RESP its response, the error event pulses once, the job whose code failed is not run
(no sample read for it after the error; a job-done record with its tag, status ReadError and
no map record), the running job completes with the model's records, and no later descriptor
is dispatched. After the clear and a new enable, a job with the same memory code runs."""

import pyuvm
from cocotb.triggers import ClockCycles

from acg_model.acq_desc import AcqStatus

from env.acq import acq_regmap as rm
from env.acq import acq_stim as st
from env.acq.acq_test_base import MCODE_BASE, AcqTestBase


@pyuvm.test()
class AcqMcodeReadErrorTest(AcqTestBase):
    SEED = 4909

    async def run_body(self):
        rng = self.rng
        band_len = 14_000
        code = st.lfsr_code(rng, 150)
        mcode = st.memory_code(rng, self.mem, MCODE_BASE, 600)
        sats = [dict(chips=st.code_chips(mcode, self.mem), doppler_hz=-700.0, amplitude=0.7)]
        await self.play_signal(sats, band_len)
        code_hi = MCODE_BASE + 75
        for round_no, (resp, beat) in enumerate(((rm.RESP_SLVERR, None), (rm.RESP_DECERR, 0))):
            await self.enable_queue(log2_size=3)
            errors_before = int(self.dut.evt_error_count_o.value)
            tag0 = 0x10 * (round_no + 1)
            long_job = self.long_job(code, tag=tag0)
            bad = st.random_desc(rng, self.acq, tag=tag0 + 1, codes=[mcode], band_len=band_len)
            follower = st.random_desc(rng, self.acq, tag=tag0 + 2, codes=[code],
                                      band_len=band_len)
            self.expect(long_job, note="running at the error")
            self.mem.add_error(MCODE_BASE, code_hi, resp, beat=beat, times=1)
            exp = self.expect(bad, note="memory-code read error")
            assert exp.status == AcqStatus.READ_ERROR and len(exp.records) == 1, \
                f"the model gives status {exp.status} for a job whose code read fails"
            for d in (long_job, bad, follower):
                self.place(d)
            reads_before = len(self.memory.served)
            await self.publish()
            await self.wait_jobs(limit_cycles=300_000)
            await ClockCycles(self.dut.clk_o, 2000)
            failed = [it for it in self.memory.served[reads_before:] if it.resp]
            assert len(failed) == 1 and MCODE_BASE <= failed[0].addr < code_hi, \
                f"reads answered with an error: {[str(f) for f in failed]}"
            later = [it for it in self.memory.served[reads_before:]
                     if it.cycle > failed[0].done_cycle]
            assert not later, f"{later[0]} after the queue stopped"
            addr = await self.regs.read40(rm.ERR_ADDR_LO, rm.ERR_ADDR_HI)
            assert addr == failed[0].addr, f"ACQ_ERR_ADDR {addr:#012x}, the failing read was " \
                f"at {failed[0].addr:#012x}"
            err = await self.regs.read(rm.ERR_RESP)
            assert err == rm.ERR_RESP_VALID | resp, f"ACQ_ERR_RESP {err:#x}"
            status = await self.regs.read(rm.STATUS)
            assert status & rm.STATUS_READ_ERROR and not status & rm.STATUS_RUNNING, \
                f"ACQ_STATUS {status:#x} after the read error"
            errors = int(self.dut.evt_error_count_o.value) - errors_before
            assert errors == 1, f"{errors} error events for one read error"
            assert tag0 + 2 not in self.sb.job_order, "the job after the error ran"
            await self.regs.write(rm.STATUS, rm.STATUS_READ_ERROR)
        await self.enable_queue(log2_size=3)
        again = st.random_desc(rng, self.acq, tag=0x50, codes=[mcode], band_len=band_len)
        await self.submit([again], note="memory code after the errors")
        await self.wait_jobs(limit_cycles=200_000)
        await self.final_checks()
