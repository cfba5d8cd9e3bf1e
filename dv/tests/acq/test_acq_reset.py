"""Acquisition, reset in the middle of a job: the core reset (the unit and the band buffers)
is asserted while a job is on the correlator and another waits in the queue. No record of the
cut job or of the waiting one may appear after the reset, the register window reads its reset values (ACQ_CTRL
0, ACQ_STATUS idle, ACQ_HEAD and ACQ_TAIL 0, ACQ_LAST 0xFFFF0000, counters 0), the pool bits are
clear, the unit is idle; then the band restarts with the same samples, the queue is enabled
again and new jobs give the model's records. A second reset hits while a job's map records are
leaving."""

import pyuvm
from cocotb.triggers import ClockCycles

from env.acq import acq_regmap as rm
from env.acq import acq_stim as st
from env.acq.acq_expect import AcqExpect
from env.acq.acq_test_base import AcqTestBase


@pyuvm.test()
class AcqResetTest(AcqTestBase):
    SEED = 5111

    async def cut(self, descs, when, settle: int = 0) -> None:
        """Publish descs, wait for `when`, reset the unit, and check that nothing follows."""
        for d in descs:
            self.place(d)
            # Records of a cut job may leave before the reset; none may come after it.
            self.sb.expect(AcqExpect(tag=d.tag, records=[], masks=[], status=0,
                                     note="cut by the reset", fields_only={}))
        await self.publish()
        await self.wait_for("the reset point", when, 200_000, step=4)
        await ClockCycles(self.dut.clk_o, settle)
        records_before = len(self.monitor.records)
        # The core reset of the block resets the band buffers with the unit (the buffer's read
        # port rules hold only across a common reset); the band restarts with its samples.
        await self.reset_design(unit=True, band=True)
        await ClockCycles(self.dut.clk_o, 3000)
        self.monitor.poll()
        late = [str(r) for r in self.monitor.records[records_before:]]
        assert not late, f"records after the reset: {late}"
        for reg, value in rm.RESET_VALUES.items():
            got = await self.regs.read(reg)
            assert got == value, f"register {reg:#07x} reads {got:#x} after the reset, reset " \
                f"value {value:#x}"
        assert self.ho.pool() == 0, f"handover pool bits {self.ho.pool():#x} after the reset"
        assert int(self.dut.idle_o.value) == 1, "unit not idle after the reset"
        for d in descs:
            self.sb.forget(d.tag)
        i, q = self.samples
        await self.load_band(0, i, q)

    async def run_body(self):
        rng = self.rng
        band_len = 14_000
        code = st.lfsr_code(rng, 127)
        sats = [dict(chips=st.code_chips(code), doppler_hz=100.0, amplitude=0.8)]
        self.samples = await self.play_signal(sats, band_len)
        await self.enable_queue(log2_size=3)
        long_job = self.long_job(code, tag=1)
        waiting = st.random_desc(rng, self.acq, tag=2, codes=[code], band_len=band_len)
        bursts = int(self.dut.acq_bursts_o.value)
        # The long job runs about 12,800 cycles: reset it 2,000 cycles after its first read.
        await self.cut([long_job, waiting],
                       lambda: int(self.dut.acq_bursts_o.value) > bursts, settle=2_000)
        await self.enable_queue(log2_size=3)
        dumping = st.random_desc(rng, self.acq, tag=3, codes=[code], band_len=band_len,
                                 rate=0, map_dump=1)
        self.sink.set_stall(90)
        records = len(self.monitor.records)
        await self.cut([dumping], lambda: int(self.dut.map_beat_count_o.value) > 0 and
                       len(self.monitor.records) >= records + 1)
        self.sink.set_stall(0)
        await self.enable_queue(log2_size=3)
        after = [st.random_desc(rng, self.acq, tag=0x10 + k, codes=[code], band_len=band_len,
                                rate=k % 3) for k in range(3)]
        await self.submit(after, note="after the resets")
        await self.wait_jobs(limit_cycles=300_000)
        await self.final_checks()
