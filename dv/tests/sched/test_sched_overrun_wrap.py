"""acg_sched: a channel lagging behind its writer across the buffer wraparound is stopped as
overrun, raises one event and is never granted again; START brings it back.

The writer runs faster than the lane can follow one channel (one word per cycle, the lane model
taking one group per cycle with idle cycles between slots), so the channel's lag grows until
the writer laps its read index; the writer is placed so that the lap happens after its write
index has passed a multiple of the buffer size (the circular buffer wraps). The lane model
answers the lapped group with overrun, as the sample-buffer status rule says. Checks: the
channel enters ChanOverrun with exactly one overrun event; its last slot_done carries overrun
at a group that was behind the buffer window; no grant reaches it afterwards while a second
channel started later keeps running; START from ChanOverrun restarts it with a first grant at
the new start index, and it then runs without overrun at a writer rate the lane can follow.
"""

import pyuvm

from env.lane.lane_cfg import CHAN_OVERRUN, CHAN_RUNNING, SBUF_WORD_SAMPLES
from sched_test_base import SchedTestBase, legal_cfg


@pyuvm.test()
class SchedOverrunWrapTest(SchedTestBase):
    MAX_CYCLES = 400_000

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        size = SBUF_WORD_SAMPLES * self.cfg["sbuf_words"]
        # Idle cycles between slots: the lane model falls behind a writer of one word per cycle.
        gap = 8 if self.cfg["lane_samples"] == 4 else 64
        await self.load_lane_model(gap_cycles=gap)
        wr0 = 5 * size - self.window // 4
        await self.setup_bands([wr0] * self.nb, [1] * self.nb, [4] * self.nb)
        self.epoch_len[0] = 1 << 22
        lag0 = self.window // 2
        item = await self.start_channel(0, self.wr_idx(0) - lag0, cfg=legal_cfg())
        assert item.answer == "done"
        start_wr = self.wr_idx(0)
        mon = self.env.monitor
        for _ in range(400):
            await self.cycles(500)
            if self.state(0) == CHAN_OVERRUN:
                break
        assert self.state(0) == CHAN_OVERRUN, f"the lagging channel is in state {self.state(0)}"
        overrun_cycle = mon.overruns[0] if mon.overruns else None
        assert len(mon.overruns) == 1, f"{len(mon.overruns)} overrun events for one channel"
        dones = [d for d in mon.dones if d["chan"] == self.chan(0)]
        last = dones[-1]
        assert last["overrun"] == 1, f"last slot_done of the lagging channel: {last}"
        assert not any(d["overrun"] for d in dones[:-1]), "overrun reported twice"
        wr_at = self.wr_at(0, last["cycle"])
        assert last["next_idx"] < wr_at - self.window + 8 * SBUF_WORD_SAMPLES, \
            f"overrun at {last['next_idx']} with write index {wr_at}: not behind the window"
        assert start_wr // size != wr_at // size, \
            f"the writer did not wrap the buffer ({start_wr} -> {wr_at}, size {size})"
        # A second channel keeps running next to the stopped one; no grant to the stopped one.
        await self.setup_bands([self.wr_idx(0)] * self.nb, [32] * self.nb, [4] * self.nb)
        item = await self.start_channel(1, self.wr_idx(0) - 1024, cfg=legal_cfg())
        assert item.answer == "done"
        await self.cycles(20_000)
        late = [g for g in mon.grants if g["chan"] == self.chan(0) and g["offer"] > last["cycle"]]
        assert not late, f"{len(late)} grants to a channel in ChanOverrun"
        assert self.state(1) == CHAN_RUNNING, f"the second channel is in state {self.state(1)}"
        # START from ChanOverrun.
        restart_idx = self.wr_idx(0) - 2048
        item = await self.start_channel(0, restart_idx, cfg=legal_cfg())
        assert item.answer == "done", f"START from ChanOverrun answered {item.answer}"
        await self.cycles(20_000)
        assert self.state(0) == CHAN_RUNNING, f"restarted channel in state {self.state(0)}"
        again = [g for g in mon.grants
                 if g["chan"] == self.chan(0) and g["offer"] > item.taken_cycle]
        assert again and again[0]["first"] == 1 and again[0]["start_idx"] == restart_idx, \
            f"first grant after the restart: {again[:1]}"
        assert len(mon.overruns) == 1, "overrun after the restart at a rate the lane follows"
        self.logger.info(f"overrun at cycle {overrun_cycle}, write index {wr_at}")
        self.check_common()
        self.drop_objection()

    def wr_at(self, band, cycle):
        value = 0
        for c, v in self.env.monitor.wr[band]:
            if c > cycle:
                break
            value = v
        return value
