"""acg_sched: START with an illegal configuration enters ChanCfgError and never runs.

Each illegal case of the specification (architecture, "Overrun and errors") is started on its
own channel next to a legal boundary case: code_len 0 and 1 (2 is legal), epoch_periods 0,
code_rate CodeRateMax + 1 (CodeRateMax is legal), a memory-code slot equal to mcode_slots (the
last slot is legal), a memory-code slot not loaded since reset (mcode_loaded_i, the register
file's record of MCODE_DATA writes), LFSR lengths 1 and 15 on either register (2 and 14 are
legal), a band beyond num_bands and a profile beyond num_profiles where the field can hold one.
(loop_closed is legal: the block has its loop engine; the loop gate is tested by
sched_loop_gate.) A refused START is answered with done (not refused), leaves the channel in
ChanCfgError, raises one configuration-error event and is never granted; the legal cases run.
A later START of the same channel with a legal configuration is accepted and runs (START is
allowed from ChanCfgError), and a lane-reported configuration error on a slot end also ends in
ChanCfgError with an event.
"""

import pyuvm

from env.lane.lane_cfg import CHAN_CFG_ERROR, CHAN_RUNNING, CODE_RATE_MAX
from sched_test_base import SchedTestBase, legal_cfg, legal_shadow


# A memory-code slot the register file reports as never written since reset.
UNLOADED_SLOT = 1


@pyuvm.test()
class SchedCfgRefusedTest(SchedTestBase):
    MAX_CYCLES = 300_000
    mcode_unloaded = (UNLOADED_SLOT,)

    def cases(self):
        """(name, cfg, shadow, legal)."""
        cfg = self.cfg
        out = [
            ("code_len 0", legal_cfg(code_len=0), legal_shadow(), False),
            ("code_len 1", legal_cfg(code_len=1), legal_shadow(), False),
            ("code_len 2", legal_cfg(code_len=2, epoch_periods=64), legal_shadow(), True),
            ("epoch_periods 0", legal_cfg(epoch_periods=0), legal_shadow(), False),
            ("code_rate max+1", legal_cfg(), legal_shadow(code_rate=CODE_RATE_MAX + 1), False),
            ("code_rate max", legal_cfg(), legal_shadow(code_rate=CODE_RATE_MAX), True),
            ("mcode slot beyond", legal_cfg(code_src=1, mcode_slot=cfg["mcode_slots"]),
             legal_shadow(), False),
            ("mcode last slot", legal_cfg(code_src=1, mcode_slot=cfg["mcode_slots"] - 1),
             legal_shadow(), True),
            ("mcode slot not loaded", legal_cfg(code_src=1, mcode_slot=UNLOADED_SLOT),
             legal_shadow(), False),
            ("lfsr_a_len 1", legal_cfg(lfsr_a_len=1), legal_shadow(), False),
            ("lfsr_b_len 15", legal_cfg(lfsr_b_len=15), legal_shadow(), False),
            ("lfsr_b_len 1", legal_cfg(lfsr_b_len=1), legal_shadow(), False),
            ("lfsr_a_len 15", legal_cfg(lfsr_a_len=15), legal_shadow(), False),
            ("lfsr lengths 2 and 14", legal_cfg(lfsr_a_len=2, lfsr_a_taps=0x3, lfsr_a_init=0x1,
                                                lfsr_b_len=14, lfsr_b_taps=0x2823,
                                                lfsr_b_init=0x3FFF), legal_shadow(), True),
        ]
        if cfg["num_bands"] < 2:
            out.append(("band beyond", legal_cfg(band=1), legal_shadow(), False))
        if cfg["num_profiles"] < 8:
            out.append(("profile beyond", legal_cfg(), legal_shadow(profile=cfg["num_profiles"]),
                        False))
            out.append(("last profile", legal_cfg(),
                        legal_shadow(profile=cfg["num_profiles"] - 1), True))
        return out

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        await self.setup_bands([2 * self.window] * self.nb, [16] * self.nb, [4] * self.nb)
        cases = self.cases()
        # Wearable has 8 local channels: run the cases in rounds, each round from reset.
        per_round = min(self.num_local - 1, len(cases))
        for first in range(0, len(cases), per_round):
            await self.run_round(cases[first:first + per_round])
        await self.lane_error_case()
        self.drop_objection()

    async def run_round(self, cases):
        await self.reset()
        self.env.monitor.clear()
        self.starts = []
        await self.setup_bands([2 * self.window] * self.nb, [16] * self.nb, [4] * self.nb)
        await self.load_lane_model()
        for k, (name, cfg, shadow, legal) in enumerate(cases):
            errors_before = len(self.env.monitor.cfg_errors)
            item = await self.start_channel(k, self.wr_idx(0) - 4096, cfg=cfg, shadow=shadow,
                                            epoch_len=3000)
            assert item.answer == "done", f"{name}: START answered {item.answer}, not done"
            await self.cycles(20)
            want = CHAN_RUNNING if legal else CHAN_CFG_ERROR
            events = len(self.env.monitor.cfg_errors) - errors_before
            if legal:
                assert self.state(k) in (CHAN_RUNNING, 1), f"{name}: state {self.state(k)}"
                assert events == 0, f"{name}: {events} configuration-error events"
            else:
                assert self.state(k) == want, f"{name}: state {self.state(k)}, want {want}"
                assert events == 1, f"{name}: {events} configuration-error events, want 1"
        await self.cycles(20_000)
        mon = self.env.monitor
        granted = {g["chan"] for g in mon.grants}
        for k, (name, _cfg, _shadow, legal) in enumerate(cases):
            chan = self.chan(k)
            if legal:
                assert chan in granted, f"{name}: the legal channel was never granted"
                assert self.state(k) == CHAN_RUNNING, f"{name}: state {self.state(k)}"
            else:
                assert chan not in granted, f"{name}: a channel in ChanCfgError was granted"
                assert self.state(k) == CHAN_CFG_ERROR, f"{name}: state {self.state(k)}"
        # START again from ChanCfgError with a legal configuration.
        k = next(i for i, case in enumerate(cases) if not case[3])
        item = await self.start_channel(k, self.wr_idx(0) - 2048, epoch_len=3000)
        assert item.answer == "done", f"restart from ChanCfgError answered {item.answer}"
        await self.cycles(5000)
        assert self.state(k) == CHAN_RUNNING, f"restarted channel in state {self.state(k)}"
        assert any(g["chan"] == self.chan(k) and g["first"] for g in mon.grants
                   if g["cycle"] > item.answer_cycle), "restarted channel got no first grant"
        self.check_common()

    async def lane_error_case(self):
        """The lane reports cfg_error on the first slot of a channel."""
        await self.reset()
        self.env.monitor.clear()
        self.starts = []
        await self.setup_bands([2 * self.window] * self.nb, [16] * self.nb, [4] * self.nb)
        self.lane_cfg_error = [False] * self.num_local
        self.lane_cfg_error[1] = True
        await self.load_lane_model()
        for k in range(2):
            item = await self.start_channel(k, self.wr_idx(0) - 4096, epoch_len=3000)
            assert item.answer == "done"
        await self.cycles(5000)
        mon = self.env.monitor
        assert self.state(1) == CHAN_CFG_ERROR, f"lane-reported error: state {self.state(1)}"
        assert self.state(0) == CHAN_RUNNING, f"neighbour channel: state {self.state(0)}"
        assert len(mon.cfg_errors) == 1, f"{len(mon.cfg_errors)} events for one lane error"
        grants1 = [g for g in mon.grants if g["chan"] == self.chan(1)]
        assert len(grants1) == 1, f"{len(grants1)} grants to a channel the lane refused"
        self.lane_cfg_error[1] = False
