"""acg_lock: the lock-change interrupt. Channels acquire and lose lock (strong prompts, then
quadrature prompts, then strong again) with LOCK_IEN set for some of them; checked: the number
of evt_lock_o pulses equals the model's (one per LOCK_CHG bit going from 0 to 1 on an enabled
channel: a pending channel gives no further event), each pulse lies between the intake and the
output of the epoch that caused it, LOCK_STAT and LOCK_CHG read back as the model says, a W1C
clear re-arms the channel (the next change raises a new event), setting LOCK_IEN for a pending
channel raises none, LOCK_IRQ_MASK selects the status bits that count (C/N0 valid not by
default). Every output bit-exact against the model."""

import pyuvm

from acg_model import lock
from lock_test_base import LockTestBase


@pyuvm.test()
class LockIrqTest(LockTestBase):
    SEED = 81

    async def phase(self, chans, prompts, idx):
        await self.send_channels([self.prompt_epochs(c, prompts, ps=2, gen=1, idx_base=idx)
                                  for c in chans])
        for w in range(self.NC // 4):
            await self.regs.checked(lock.REG_LOCK_STAT + 4 * w, False)
        for w in range(max(1, self.NC // 32)):
            await self.regs.checked(lock.REG_LOCK_CHG + 4 * w, False)
        return idx + len(prompts)

    async def run_phase(self):
        self.raise_objection()
        await self.start()
        nc = self.NC
        chans = [c % nc for c in (0, 1, 2, 3, 5, nc - 1)]
        ien = {chans[0], chans[2], chans[5]}
        for c in chans:
            await self.program(c, **self.params(mode=0, ps=2, win=4, sym_len=4))
        for w in range(max(1, nc // 32)):
            bits = sum(1 << (c - 32 * w) for c in ien if 32 * w <= c < 32 * w + 32)
            await self.regs.checked(lock.REG_LOCK_IEN + 4 * w, True, bits)
        strong, quad = [(3000, 40)] * 70, [(2000, 2100)] * 300
        idx = await self.phase(chans, strong, 0)
        events = self.model.events
        assert events == len(ien), f"model: {events} events for {len(ien)} enabled channels"
        idx = await self.phase(chans, quad, idx)
        assert self.model.events == events, "a pending channel raised a second event"
        # Clear half the pending bits, set IEN for a pending channel without an event.
        w0 = 0
        await self.regs.checked(lock.REG_LOCK_CHG + 4 * w0, True,
                                (1 << chans[0]) | (1 << chans[1]))
        bits = sum(1 << c for c in ien | {chans[3]} if c < 32)
        await self.regs.checked(lock.REG_LOCK_IEN + 4 * w0, True, bits)
        await self.phase(chans, [(2000, 2100)] * 5, idx)
        idx += 5
        # Regain lock: chans[0] (cleared, enabled) raises again, chans[3] (pending) does not.
        idx = await self.phase(chans, strong, idx)
        # Only C/N0 valid counts: a restart (cn0_valid drops) on a cleared channel.
        await self.regs.checked(lock.REG_LOCK_CHG + 4 * w0, True, 0xFFFF_FFFF)
        await self.set_global(lock.REG_LOCK_IRQ_MASK, lock.ST_CN0_VALID)
        await self.send_channels([self.prompt_epochs(c, [(3000, 40)] * 2, ps=2, gen=2)
                                  for c in chans])
        self.final()
        got = int(self.dut.evt_count_o.value)
        assert got == self.model.events, f"{got} events, the model {self.model.events}"
        self.check_event_timing()
        self.report(f"{got} lock-change events: {self.model.event_log}")
        self.drop_objection()

    def check_event_timing(self):
        """Each event between the intake and the output of the epoch that caused it."""
        sb = self.sb
        for (chan, idx, count), cycle in zip(self.model.event_log, sb.events):
            # the count-th epoch taken is the n-th of its channel
            n = sum(1 for item in sb.taken[:count - 1] if item["epoch"]["chan"] == chan)
            t_in, t_out = sb.taken_cycles[chan][n], sb.out_cycles[chan][n]
            assert t_in < cycle <= t_out, \
                f"event of channel {chan} epoch {idx} at cycle {cycle}, the epoch taken at " \
                f"{t_in} and out at {t_out}"
