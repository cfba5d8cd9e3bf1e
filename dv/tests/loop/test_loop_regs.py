"""acg_loop: the register window 0x0A000 .. 0x0AFFF against the specification's register model.

Reset values of every register; read-back of the staging registers with their field masks and
of every coefficient and mode register; reads with wstrb = 0 (as the register file forwards
them) and any other strobe; SLVERR for a write with a partial strobe, an unaligned or unmapped
offset (0x018, the earlier pull-in counts, and the gaps between the sets among them), a write
to a read-only register (LOOP_CMD_STATUS, LOOP_RB, the counters), none of which changes
anything; LOOP_CMD refusals (unknown operation, channel beyond num_channels, WRITE without a
group or with timing 3, a finger at or above NF, a set at or above LoopSets) with the refused
status and no change; a staging write while a command is busy answered SLVERR without effect;
WRITE of each group alone, now and deferred; READ of parameters (into every staging register)
and of the state after epochs (LOOP_RB against the model's state); READ_PENDING; RESET making
the next epoch an initialization epoch; the LOOP_EPOCHS, LOOP_UPDATES and LOOP_SWITCHES
counters; a command finishing within the specification's 128 cycles.
"""

import pyuvm
from cocotb.triggers import FallingEdge

from acg_model import loop
from loop_random import random_params, random_sets
from loop_test_base import LoopTestBase

CMD_CYCLES = 128


@pyuvm.test()
class LoopRegsTest(LoopTestBase):

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        rng = self.rng
        port = self.port
        sets_n = self.engine.loop_sets
        coef_regs = [loop.coef_reg(s, k) for s in range(sets_n) for k in range(loop.NUM_COEFS)]
        mode_regs = [loop.mode_reg(s) for s in range(sets_n)]
        regs = [loop.REG_LOOP_CMD, loop.REG_LOOP_CMD_STATUS, *loop.STAGING,
                *[loop.REG_LOOP_RB + 4 * k for k in range(loop.LOOP_RB_WORDS)],
                loop.REG_LOOP_EPOCHS, loop.REG_LOOP_UPDATES, loop.REG_LOOP_SWITCHES,
                *coef_regs, *mode_regs]
        for off in regs:
            await port.checked(off, False)
        # Bus errors change nothing.
        bad = [(off, True, rng.getrandbits(32), 0xF) for off in
               (loop.REG_LOOP_CMD_STATUS, loop.REG_LOOP_RB, loop.REG_LOOP_RB + 60,
                loop.REG_LOOP_EPOCHS, loop.REG_LOOP_UPDATES, loop.REG_LOOP_SWITCHES)]
        unmapped = (0x008, 0x018, 0x034, 0x03C, 0x08C, 0x0FC, loop.mode_reg(0) + 4,
                    loop.coef_reg(0, 0) + 0x3C, loop.coef_reg(sets_n, 0), 0xFFC)
        bad += [(off, w, rng.getrandbits(32), 0xF) for off in unmapped for w in (False, True)]
        bad += [(loop.REG_STG_CTRL, True, 0x1, strb) for strb in (0x0, 0x1, 0x7, 0xE)]
        bad += [(loop.REG_STG_CTRL, False, 0, strb) for strb in (0x0, 0x5, 0xF)]
        bad += [(loop.coef_reg(1, 3), True, 0x1234, 0x3), (loop.mode_reg(1), True, 3, 0x1),
                (loop.REG_LOOP_CMD, True, loop.cmd_word(2, 0), 0x1)]
        for off, write, wdata, strb in bad:
            await port.checked(off, write, wdata, strb)
        for off in regs:
            await port.checked(off, False)
        # Staging masks, coefficient and mode fields.
        for off in loop.STAGING:
            await port.checked(off, True, 0xFFFF_FFFF)
            await port.checked(off, False)
        for off in coef_regs + mode_regs:
            await port.checked(off, True, rng.getrandbits(32))
        for off in coef_regs + mode_regs:
            await port.checked(off, False)
        # Refused commands.
        refused = [loop.cmd_word(0, 1), loop.cmd_word(5, 1), loop.cmd_word(15, 1),
                   loop.cmd_word(loop.CMD_READ, self.NC), loop.cmd_word(loop.CMD_RESET, 255),
                   loop.cmd_word(loop.CMD_WRITE, 0, ()),
                   loop.cmd_word(loop.CMD_WRITE, 0, (0,), 3)]
        for word in refused:
            await port.command(word)
        prm = self.base_params()
        if self.NF < 8:
            await port.write_channel(0, dict(prm, fl=self.NF), (0,))
        if sets_n < 8:
            await port.write_channel(0, dict(prm, set_long=sets_n), (1,))
        # Every channel written, each group alone for some, deferred for others.
        await port.write_coefs(random_sets(rng, sets_n))
        chans = rng.sample(range(self.NC), min(6, self.NC))
        for n, c in enumerate(chans):
            prm = random_params(rng, self.NF, self.cfg["num_bands"], sets_n)
            prm.update(enable=1, override=0)
            if n % 2:
                await port.write_channel(c, prm)
            else:
                for g in range(4):
                    await port.write_channel(c, prm, (g,))
        # READ returns the active parameters into the staging registers.
        for c in chans:
            await port.command(loop.cmd_word(loop.CMD_READ, c))
            for off in loop.STAGING:
                await port.checked(off, False)
        # Deferred writes: at epoch 2 on one channel, at the next commit on another.
        defer = {chans[0]: (loop.TIMING_EPOCH, 2), chans[1]: (loop.TIMING_COMMIT, None)}
        for c, (timing, at) in defer.items():
            new = random_params(rng, self.NF, self.cfg["num_bands"], sets_n)
            new.update(enable=1, override=0, band=self.engine.params[c]["band"])
            await port.write_channel(c, new, (0, 2), timing, at)
            await port.command(loop.cmd_word(loop.CMD_READ_PENDING, c))
            for off in loop.STAGING:
                await port.checked(off, False)
            await port.read_state(c)
        # Epochs, then READ of the state of each channel.
        await self.release()
        lk = {"status": loop.LOCK_PESS}
        for e in range(3):
            for c in chans:
                flags = 0x08 if (c == chans[1] and e == 2) else 0     # shadow_host
                await self.push(self.random_epoch(c, e, flags, bits=20), lk)
            await self.drain()
        for c in chans:
            await port.read_state(c)
        # RESET: the next epoch is an initialization epoch (the model checks the update).
        await port.command(loop.cmd_word(loop.CMD_RESET, chans[0]))
        await port.read_state(chans[0])
        for c in chans:
            await self.push(self.random_epoch(c, 3, bits=20), lk)
        await self.drain()
        await port.read_state(chans[0])
        # A command while epochs are in flight: it waits for them (busy), new epochs wait for
        # it, and a staging write while busy is answered SLVERR without effect. The READ is of
        # a channel without epochs in flight, so the model's order does not matter.
        await self.release(False)
        for c in chans[1:]:
            await self.push(self.random_epoch(c, 4, bits=20), lk)
        taken = int(self.dut.epochs_taken_o.value)
        await self.release()
        while int(self.dut.epochs_taken_o.value) == taken:     # an epoch is in flight
            await FallingEdge(self.dut.clk)
        await port.access(loop.REG_LOOP_CMD, True, loop.cmd_word(loop.CMD_READ, chans[0]))
        t_cmd = port.req_cycle          # the cycle the command reached the engine
        self.regs.access(loop.REG_LOOP_CMD, True, loop.cmd_word(loop.CMD_READ, chans[0]))
        got = await port.access(loop.REG_STG_CARR_AID, True, 0x5A5A_5A5A)
        status, _ = await port.access(loop.REG_LOOP_CMD_STATUS, False)
        t_busy = self.now()
        assert status & loop.STATUS_BUSY, \
            f"READ behind an epoch in flight not busy (status {status:#x})"
        assert got[1], "staging write while LOOP_CMD_STATUS.busy was not refused"
        while (await port.access(loop.REG_LOOP_CMD_STATUS, False))[0] & loop.STATUS_BUSY:
            t_busy = self.now()
            assert t_busy - t_cmd <= CMD_CYCLES + 20, f"READ busy for {t_busy - t_cmd} cycles"
        await self.drain()
        # Epochs taken up to two cycles after the command reached the engine came before it.
        during = [e for e in self.log.epochs if t_cmd + 2 < e["cycle"] <= t_busy - 2]
        assert not during, f"{len(during)} epochs taken while the command was busy " \
            f"(cycles {t_cmd} .. {t_busy})"
        self.logger.info(f"READ behind epochs in flight: busy from cycle {t_cmd} to {t_busy}")
        for off in loop.STAGING:
            await port.checked(off, False)
        for reg in (loop.REG_LOOP_EPOCHS, loop.REG_LOOP_UPDATES, loop.REG_LOOP_SWITCHES):
            await port.checked(reg, False)
        for _ in range(4):
            await FallingEdge(self.dut.clk)
        self.final()
        self.drop_objection()
