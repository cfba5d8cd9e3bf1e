"""Acquisition, queue control: an enable with a descriptor-ring base not 4 KiB aligned, or a
size code of 0 or 13, is refused (ACQ_STATUS bit 2, not running, nothing fetched) and the bit
clears by writing 1; an accepted enable runs with ACQ_HEAD and ACQ_TAIL at 0. While a long job
runs and the next is dispatched, four more descriptors are fetched (ACQ_TAIL counts the six
fetched) and the queue is disabled: the two dispatched jobs run to their records (equal to the
model's), the four waiting ones are dropped (no record, no sample read for them), the status
shows the queue stopped and the unit idle, ACQ_LAST holds the last job; enabled again, the
queue starts from slot 0 and runs new jobs."""

import pyuvm
from cocotb.triggers import ClockCycles

from env.acq import acq_regmap as rm
from env.acq import acq_stim as st
from env.acq.acq_test_base import RING_BASE, AcqTestBase


@pyuvm.test()
class AcqQueueCtrlTest(AcqTestBase):
    SEED = 6121

    async def refused_enable(self, base: int, size: int) -> None:
        await self.regs.write(rm.CTRL, 0)
        await self.regs.write(rm.BASE_LO, base & 0xFFFF_FFFF)
        await self.regs.write(rm.BASE_HI, base >> 32)
        await self.regs.write(rm.SIZE, size)
        reads = len(self.memory.served)
        await self.regs.write(rm.CTRL, rm.CTRL_ENABLE)
        await self.regs.write(rm.HEAD, 1)
        await ClockCycles(self.dut.clk_o, 200)
        status = await self.regs.read(rm.STATUS)
        where = f"enable with base {base:#x}, size {size}"
        assert status & rm.STATUS_REFUSED and not status & rm.STATUS_RUNNING, \
            f"{where}: ACQ_STATUS {status:#x} (refused and not running expected)"
        assert len(self.memory.served) == reads, f"{where}: a descriptor was fetched"
        await self.regs.write(rm.STATUS, rm.STATUS_REFUSED)
        status = await self.regs.read(rm.STATUS)
        assert not status & rm.STATUS_REFUSED, f"{where}: ACQ_STATUS {status:#x} after the clear"

    async def run_body(self):
        rng = self.rng
        band_len = 14_000
        code = st.lfsr_code(rng, 127)
        sats = [dict(chips=st.code_chips(code), doppler_hz=-200.0, amplitude=0.8)]
        await self.play_signal(sats, band_len)
        await self.refused_enable(RING_BASE + 0x100, 4)
        await self.refused_enable(RING_BASE, 0)
        await self.refused_enable(RING_BASE, 13)
        await self.enable_queue(log2_size=3)
        first = [self.long_job(code, tag=1),
                 st.random_desc(rng, self.acq, tag=2, codes=[code], band_len=band_len,
                                ncoh=2, ncnc=2)]
        waiting = [st.random_desc(rng, self.acq, tag=3 + k, codes=[code], band_len=band_len)
                   for k in range(4)]
        await self.submit(first, note="dispatched before the disable")
        for d in waiting:
            self.place(d)
        await self.publish()
        await self.wait_for("six descriptors fetched", lambda: len(self.memory.served) >= 6,
                            20_000, step=8)
        await ClockCycles(self.dut.clk_o, 50)
        tail = await self.regs.read(rm.TAIL)
        assert tail == 6, f"ACQ_TAIL {tail} with six descriptors fetched"
        head = await self.regs.read(rm.HEAD)
        assert head == 6, f"ACQ_HEAD reads {head}, 6 written"
        assert not self.sb.job_order, "a job finished before the disable point"
        await self.regs.write(rm.CTRL, 0)
        await self.wait_jobs(limit_cycles=200_000)
        await ClockCycles(self.dut.clk_o, 3000)
        self.monitor.poll()
        late = [str(r) for r in self.monitor.records if r.tag >= 3]
        assert not late, f"records of dropped descriptors: {late}"
        assert len(self.memory.served) == 6, \
            f"{len(self.memory.served)} reads: a descriptor was fetched after the disable"
        status = await self.regs.read(rm.STATUS)
        assert not status & rm.STATUS_RUNNING and status & rm.STATUS_IDLE, \
            f"ACQ_STATUS {status:#x} after the disable (stopped and idle expected)"
        last = rm.last_fields(await self.regs.read(rm.LAST))
        assert last["tag"] == self.sb.job_order[-1] and last["ho_chan"] == 0xFFFF, \
            f"ACQ_LAST {last}, last job-done record of tag {self.sb.job_order[-1]}"
        await self.enable_queue(log2_size=3)
        again = [st.random_desc(rng, self.acq, tag=0x20 + k, codes=[code], band_len=band_len)
                 for k in range(2)]
        await self.submit(again, note="after the disable")
        await self.wait_jobs(limit_cycles=200_000)
        await self.final_checks()
