"""acg_sched: a band stop and restart under running channels (doc/units/sched.rst, "Run state of
a channel", "Band stop and restart").

Channels run on every band with 1 ms-like epochs behind their writers, some of them with a
slot in flight when the band stops. Band 0 stops: every running channel of band 0 enters
ChanOverrun with one overrun event, at once or at the end of its slot in flight, whatever that
slot reports; the channels of the other band (handset) keep running; no band-0 channel is
granted while the band is stopped. A channel STARTed while band 0 is stopped stays
ChanStarting. Band 0 starts again with its write index back at 0: the channel started while it
was stopped gets its first grant at its start index on the new run, the stopped channels are
never granted until a START brings them back, and then they run without overrun. Every grant,
state and event is checked against the reference model.
"""

import pyuvm
from cocotb.triggers import FallingEdge

from env.lane.lane_cfg import CHAN_OVERRUN, CHAN_RUNNING, CHAN_STARTING
from sched_test_base import SchedTestBase, legal_cfg

EPOCH = {0: 8184, 1: 4092}      # samples per epoch of each band (short epochs)


@pyuvm.test()
class SchedBandRestartTest(SchedTestBase):
    MAX_CYCLES = 2_500_000
    SEED = 5

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        handset = self.nb == 2
        period = await self.setup_nominal_bands([40_000, 20_000])
        nch = 12 if handset else 6
        bands = {k: self.band_of(k) for k in range(nch)}
        for k in range(nch):
            self.epoch_len[k] = EPOCH[bands[k]]
        await self.load_lane_model(gap_cycles=2)
        for k in range(nch):
            b = bands[k]
            lag = 512 + self.rng.randrange(0, EPOCH[b] // 64) * 64
            item = await self.start_channel(k, self.wr_idx(b) - lag, cfg=legal_cfg(band=b))
            assert item.answer == "done", f"START of local {k}: {item.answer}"
        # Three epochs of running, then stop band 0 while some slot is in flight.
        await self.cycles(3 * EPOCH[0] * period[0] // 8)
        mon = self.env.monitor
        for _ in range(2000):
            open_slots = len(mon.grants) - len(mon.dones)
            if open_slots and mon.grants[-1]["chan"] % self.cfg["num_lanes"] == self.LANE_IDX \
                    and bands[mon.grants[-1]["chan"] // self.cfg["num_lanes"]] == 0:
                break
            await self.cycles(7)
        stop_cycle = self.now()
        self.set_running(self.running & ~1)
        await self.cycles(4000)
        band0 = [k for k in range(nch) if bands[k] == 0]
        others = [k for k in range(nch) if bands[k] != 0]
        for k in band0:
            assert self.state(k) == CHAN_OVERRUN, f"local {k} of the stopped band in state " \
                f"{self.state(k)}"
        for k in others:
            assert self.state(k) == CHAN_RUNNING, f"local {k} of band 1 in state {self.state(k)}"
        # One evt_overrun_o pulse per cycle in which channels stop (IRQ_STATUS bit 1): at the
        # band stop for those without a slot in flight, at the slot end for the others.
        assert 1 <= len(mon.overruns) <= len(band0), \
            f"{len(mon.overruns)} overrun pulses for {len(band0)} channels of the stopped band"
        pulses = len(mon.overruns)
        # START while band 0 is stopped: the channel waits.
        waiting = nch
        self.epoch_len[waiting] = EPOCH[0]
        await self.load_lane_model(gap_cycles=2)
        item = await self.start_channel(waiting, 4096, cfg=legal_cfg(band=0))
        assert item.answer == "done", f"START on a stopped band: {item.answer}"
        await self.cycles(2000)
        assert self.state(waiting) == CHAN_STARTING, f"state {self.state(waiting)}"
        late = [g for g in mon.grants if g["offer"] > stop_cycle + 8
                and g["chan"] // self.cfg["num_lanes"] in band0 + [waiting]]
        assert not late, f"{len(late)} grants to band-0 channels after the band stopped"
        # Band 0 runs again from write index 0.
        await self.restart_band0(period)
        restart = self.now()
        await self.cycles(3 * EPOCH[0] * period[0] // 8)
        firsts = [g for g in mon.grants if g["chan"] == self.chan(waiting)]
        assert firsts and firsts[0]["first"] and firsts[0]["start_idx"] == 4096, \
            f"first grant of the channel started while the band was stopped: {firsts[:1]}"
        assert firsts[0]["offer"] > restart, "granted before the band ran again"
        again = [g for g in mon.grants if g["offer"] > restart
                 and g["chan"] // self.cfg["num_lanes"] in band0]
        assert not again, f"{len(again)} grants to channels stopped by the band stop"
        # START brings the stopped channels back on the new run.
        for k in band0:
            item = await self.start_channel(k, self.wr_idx(0) - 1024, cfg=legal_cfg(band=0))
            assert item.answer == "done", f"restart of local {k}: {item.answer}"
        await self.cycles(3 * EPOCH[0] * period[0] // 8)
        for k in band0 + others + [waiting]:
            assert self.state(k) == CHAN_RUNNING, f"local {k} in state {self.state(k)} at the end"
        assert len(mon.overruns) == pulses, f"{len(mon.overruns) - pulses} overrun pulses after " \
            f"the band stop"
        self.check_common()
        self.drop_objection()

    async def restart_band0(self, period):
        """The writer of band 0 restarts at 0 with the band's next run."""
        dut = self.dut
        idx = [0] + [self.wr_idx(b) for b in range(1, self.nb)]
        self.set_vector(dut.wr_load_idx_i, idx, 48)
        dut.wr_load_i.value = 1
        await FallingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.wr_load_i.value = 0
        await self.cycles(2)
        self.set_running(self.running | 1)
        await self.cycles(1)
