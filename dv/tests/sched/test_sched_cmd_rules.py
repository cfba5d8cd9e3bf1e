"""acg_sched: host command rules, answers and the channel state RAM commands they issue.

Per doc/registers.rst ("Channel commands") and doc/interfaces.rst: every accepted command gets
exactly one answer; START on an idle channel is done and writes configuration, start values
and shadow to the channel state RAM (ChanRamStart, payload checked field by field); START on a
starting or running channel is refused and changes nothing; SHADOW on a running channel is done
and writes the host shadow (ChanRamShadow); SHADOW on an idle, overrun or configuration-error
channel is refused; an unknown operation is refused; READ is done with one readback carrying the
state, the next read index and the context summary the channel RAM answered; STOP on a running
channel is done, the slot in flight ends, the channel becomes idle and is never granted again;
a refused command issues no RAM command. Commands are also sent under RAM back-pressure.
"""

import pyuvm

from env.lane.lane_cfg import CHAN_CFG_ERROR, CHAN_IDLE, CHAN_OVERRUN, CHAN_RUNNING, CHAN_STARTING, \
    CMD_READ, CMD_SHADOW, CMD_START, CMD_STOP, RAM_READ, RAM_SHADOW, RAM_START
from sched_test_base import SchedTestBase, legal_cfg, legal_shadow


@pyuvm.test()
class SchedCmdRulesTest(SchedTestBase):
    MAX_CYCLES = 300_000

    async def expect(self, op, k, answer, cfg=None, start=None, shadow=None, ram_op=None):
        mon = self.env.monitor
        ram_before = len(mon.ram)
        state_before = self.state(k)
        item = await self.command(op, self.chan(k), cfg, start, shadow)
        assert item.answer == answer, \
            f"op {op} on local channel {k} in state {state_before}: {item.answer}, want {answer}"
        await self.cycles(30)
        new_ram = mon.ram[ram_before:]
        if answer == "refused" or ram_op is None:
            assert not [r for r in new_ram if r["chan"] == self.chan(k)], \
                f"op {op} ({answer}) issued RAM commands {new_ram}"
            if answer == "refused":
                assert self.state(k) == state_before, \
                    f"refused op {op} changed the state {state_before} -> {self.state(k)}"
        else:
            mine = [r for r in new_ram if r["chan"] == self.chan(k)]
            assert len(mine) == 1 and mine[0]["op"] == ram_op, \
                f"op {op}: RAM commands {mine}, want one of operation {ram_op}"
            return item, mine[0]
        return item, None

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        await self.setup_bands([2 * self.window] * self.nb, [64] * self.nb, [4] * self.nb)
        await self.load_lane_model()
        self.dut.ram_stall_pct_i.value = 40
        wr = self.wr_idx(0)
        cfg = legal_cfg(code_len=511, epoch_periods=3, sec_len=20, sec_code=0x842E9,
                        lfsr_a_short=100, boc_en=1)
        shadow = legal_shadow(code_rate=0x2345_6789, carr_rate=-12345, profile=1, tap_spacing=2)
        start = {"start_idx": wr - 3000, "code_chip": 17, "code_frac": 0xDEAD_BEEF, "sec_idx": 3,
                 "period_idx": 1, "carr_phase": 0x1234_5678}
        # START on an idle channel: RAM write with every field.
        assert self.state(0) == CHAN_IDLE
        self.epoch_len[0] = 2500
        await self.load_lane_model()
        item, ram = await self.expect(CMD_START, 0, "done", cfg, start, shadow, RAM_START)
        self.starts.append((item.answer_cycle, 0, start["start_idx"]))
        assert ram["cfg"] == self.types.ram_cmd.unpack(
            self.types.ram_cmd.pack({"cfg": cfg}))["cfg"], f"START cfg {ram['cfg']}"
        for name, value in start.items():
            assert ram["start"][name] == value, f"START start.{name} {ram['start'][name]}"
        for name, value in shadow.items():
            got = ram["shadow"][name]
            assert got == value, f"START shadow.{name} {got}, want {value}"
        assert self.state(0) in (CHAN_STARTING, CHAN_RUNNING)
        # START again while starting or running: refused.
        await self.expect(CMD_START, 0, "refused", cfg, start, shadow)
        await self.cycles(2000)
        assert self.state(0) == CHAN_RUNNING, f"state {self.state(0)} after 2000 cycles"
        await self.expect(CMD_START, 0, "refused", cfg, start, shadow)
        # SHADOW on the running channel: host shadow write.
        new_shadow = legal_shadow(code_rate=0x1111_2222, carr_rate=777, profile=2, tap_spacing=1)
        _item, ram = await self.expect(CMD_SHADOW, 0, "done", shadow=new_shadow,
                                       ram_op=RAM_SHADOW)
        for name, value in new_shadow.items():
            assert ram["shadow"][name] == value, f"SHADOW shadow.{name} {ram['shadow'][name]}"
        # SHADOW on an idle channel: refused.
        assert self.state(1) == CHAN_IDLE
        await self.expect(CMD_SHADOW, 1, "refused", shadow=new_shadow)
        # Unknown operations: refused, on idle and running channels.
        for op in (0, 5, 9, 15):
            await self.expect(op, 0, "refused")
            await self.expect(op, 1, "refused")
        # READ: readback of state, next read index and the RAM's context summary.
        item, _ram = await self.expect(CMD_READ, 0, "done", ram_op=RAM_READ)
        rb = item.readback
        chan = self.chan(0)
        assert rb["state"] == CHAN_RUNNING, f"READ state {rb['state']}"
        ctx = rb["ctx"]
        want_ctx = {"epoch_idx": 1000 + chan, "code_chip": chan, "code_frac": 0x1000_0000 + chan,
                    "carr_phase": 0x2000_0000 + chan, "code_rate": 0x3000_0000 + chan,
                    "carr_rate": 0x4000_0000 + chan}
        for name, value in want_ctx.items():
            assert ctx[name] == value, f"READ ctx.{name} {ctx[name]:#x}, want {value:#x}"
        mon = self.env.monitor
        dones = [d for d in mon.dones if d["chan"] == chan and d["cycle"] < item.taken_cycle]
        nxt = dones[-1]["next_idx"] if dones else start["start_idx"]
        later = [d for d in mon.dones if d["chan"] == chan
                 and item.taken_cycle <= d["cycle"] <= item.answer_cycle]
        assert rb["next_idx"] == nxt or later, f"READ next_idx {rb['next_idx']}, want {nxt}"
        assert rb["late_count"] == 0, f"READ late_count {rb['late_count']}"
        item, _ram = await self.expect(CMD_READ, 1, "done", ram_op=RAM_READ)
        assert item.readback["state"] == CHAN_IDLE
        # STOP: the channel ends its slot, becomes idle, is never granted again.
        item, _ram = await self.expect(CMD_STOP, 0, "done")
        await self.cycles(3000)
        assert self.state(0) == CHAN_IDLE, f"state {self.state(0)} after STOP"
        late = [g for g in mon.grants if g["chan"] == chan and g["offer"] > item.answer_cycle]
        assert not late, f"grants after STOP: {late}"
        dones = [d for d in mon.dones if d["chan"] == chan]
        grants = [g for g in mon.grants if g["chan"] == chan]
        assert len(dones) == len(grants), f"{len(grants)} grants, {len(dones)} slot ends"
        await self.expect(CMD_SHADOW, 0, "refused", shadow=new_shadow)
        # START after STOP is legal again.
        start2 = dict(start, start_idx=self.wr_idx(0) - 2000)
        item, _ram = await self.expect(CMD_START, 0, "done", cfg, start2, shadow, RAM_START)
        self.starts.append((item.answer_cycle, 0, start2["start_idx"]))
        await self.cycles(3000)
        assert self.state(0) == CHAN_RUNNING
        firsts = [g for g in mon.grants if g["chan"] == chan and g["cycle"] > item.answer_cycle]
        assert firsts and firsts[0]["first"] and firsts[0]["start_idx"] == start2["start_idx"], \
            f"first grant after the restart: {firsts[:1]}"
        # SHADOW on overrun and configuration-error channels: refused.
        item, _ram = await self.expect(CMD_START, 2, "done", legal_cfg(code_len=1),
                                       {"start_idx": self.wr_idx(0) - 2000}, legal_shadow(),
                                       None)
        assert self.state(2) == CHAN_CFG_ERROR
        await self.expect(CMD_SHADOW, 2, "refused", shadow=new_shadow)
        await self.expect(CMD_START, 3, "done", legal_cfg(),
                          {"start_idx": self.wr_idx(0) - self.window - 4096}, legal_shadow(),
                          RAM_START)
        await self.cycles(200)
        assert self.state(3) == CHAN_OVERRUN, f"a start behind the buffer: state {self.state(3)}"
        await self.expect(CMD_SHADOW, 3, "refused", shadow=new_shadow)
        self.check_common()
        self.drop_objection()
