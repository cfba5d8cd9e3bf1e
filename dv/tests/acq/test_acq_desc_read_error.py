"""Acquisition, descriptor read errors: while a long job runs, the fetch of the next
descriptor answers SLVERR (first round) or DECERR (second round, on the last beat only). The
queue stops: ACQ_ERR_ADDR holds the address of the failing read request, ACQ_ERR_RESP its
response with the valid bit, ACQ_STATUS shows the stop (bit 1) and not running, the error event
pulses once, the failed descriptor gives a job-done record with tag 0, status ReadError, channel
0xFFFF and every other field 0, no later descriptor is fetched or dispatched, and the running job completes
with the model's records. The host clears the stop, enables the queue again and the next jobs
run normally."""

import pyuvm
from cocotb.triggers import ClockCycles

from acg_model.acq_desc import AcqStatus
from acg_model.acq_records import JobDone

from env.acq import acq_regmap as rm
from env.acq import acq_stim as st
from env.acq.acq_expect import AcqExpect
from env.acq.acq_test_base import AcqTestBase


@pyuvm.test()
class AcqDescReadErrorTest(AcqTestBase):
    SEED = 4808

    async def run_body(self):
        rng = self.rng
        band_len = 14_000
        code = st.lfsr_code(rng, 150)
        sats = [dict(chips=st.code_chips(code), doppler_hz=500.0, amplitude=0.7)]
        await self.play_signal(sats, band_len)
        for round_no, (resp, beat) in enumerate(((rm.RESP_SLVERR, None), (rm.RESP_DECERR, 7))):
            await self.enable_queue(log2_size=3)
            errors_before = int(self.dut.evt_error_count_o.value)
            tag0 = 0x10 * (round_no + 1)
            long_job = self.long_job(code, tag=tag0)
            self.expect(long_job, note="running at the error")
            self.place(long_job)
            bad_slot = self.slot_addr(self.head)
            followers = [st.random_desc(rng, self.acq, tag=tag0 + 1 + k, codes=[code],
                                        band_len=band_len) for k in range(3)]
            for d in followers:
                self.place(d)
            self.mem.add_error(bad_slot, bad_slot + 128, resp, beat=beat, times=1)
            # The record of a failed descriptor read: tag 0, status ReadError, channel 0xFFFF,
            # every other field 0 (acquisition unit page, "Job queue").
            record = JobDone(tag=0, status=int(AcqStatus.READ_ERROR), ho_chan=0xFFFF).beats()
            self.sb.expect(AcqExpect(tag=0, records=[record], masks=[None],
                                     status=int(AcqStatus.READ_ERROR),
                                     note="descriptor read error"))
            reads_before = len(self.memory.served)
            await self.publish()
            await self.wait_jobs(limit_cycles=300_000)
            await ClockCycles(self.dut.clk_o, 2000)
            failed = [it for it in self.memory.served[reads_before:] if it.resp]
            assert len(failed) == 1 and failed[0].addr == bad_slot, \
                f"reads answered with an error: {[str(f) for f in failed]}"
            # Nothing is requested once the error has been answered.
            later = [it for it in self.memory.served[reads_before:]
                     if it.cycle > failed[0].done_cycle]
            assert not later, f"{later[0]} after the queue stopped"
            addr = await self.regs.read40(rm.ERR_ADDR_LO, rm.ERR_ADDR_HI)
            assert addr == bad_slot, f"ACQ_ERR_ADDR {addr:#012x}, the failing read was at " \
                f"{bad_slot:#012x}"
            err = await self.regs.read(rm.ERR_RESP)
            assert err == rm.ERR_RESP_VALID | resp, f"ACQ_ERR_RESP {err:#x}, expected " \
                f"{rm.ERR_RESP_VALID | resp:#x}"
            status = await self.regs.read(rm.STATUS)
            assert status & rm.STATUS_READ_ERROR and not status & rm.STATUS_RUNNING, \
                f"ACQ_STATUS {status:#x} after the read error"
            errors = int(self.dut.evt_error_count_o.value) - errors_before
            assert errors == 1, f"{errors} error events for one read error"
            # Clear the stop and enable again.
            await self.regs.write(rm.STATUS, rm.STATUS_READ_ERROR)
            status = await self.regs.read(rm.STATUS)
            assert not status & rm.STATUS_READ_ERROR, f"ACQ_STATUS {status:#x} after the clear"
        await self.enable_queue(log2_size=3)
        after = [st.random_desc(rng, self.acq, tag=0x50 + k, codes=[code], band_len=band_len)
                 for k in range(2)]
        await self.submit(after, note="after the errors")
        await self.wait_jobs(limit_cycles=200_000)
        await self.final_checks()
