"""acg_lock: the register window. Every offset of the 4 KiB window read at reset (values and
SLVERR against the register model: reset values, unmapped offsets, LOCK_STAT, LOCK_CHG and
LOCK_IEN words beyond the configuration's channels); writes to every RO register and every
unmapped offset refused without effect; a partial strobe refused on every writable register;
every RW register's field mask (all ones, then zero, then its reset value restored);
LOCK_CHG W1C and LOCK_IEN bits beyond num_channels; every answer one cycle after its request;
LOCK_CMD: each refusal rule (unknown operation, channel beyond num_channels, fp at or above
num_fingers, mode 3, win outside 2..20, sym_len outside 1..20, sym_ofs at or above sym_len,
mode 1 with win != sym_len) with the status bits, WRITE, READ into the staging registers and
LOCK_RB, RESET; a staging write and a LOCK_CMD write while a command is busy behind epochs in
flight; LOCK_EPOCHS counting the epochs taken."""

import pyuvm

from acg_model import lock
from lock_test_base import LockTestBase

RW = [*lock.STAGING, *lock.GLOBAL_RESET]


@pyuvm.test()
class LockRegsTest(LockTestBase):
    SEED = 91

    async def run_phase(self):
        self.raise_objection()
        await self.start()
        regs = self.regs
        for off in range(0, 0x1000, 4):
            await regs.checked(off, False)
        ro = [lock.REG_LOCK_CMD_STATUS, lock.REG_LOCK_EPOCHS, lock.REG_LOCK_RB,
              lock.REG_LOCK_RB + 12, lock.REG_LOCK_STAT, lock.REG_LOCK_STAT + 4]
        unmapped = [0x008, 0x00C, 0x020, 0x03C, 0x050, 0x07C, 0x0A4, 0x0FC,
                    lock.REG_LOCK_STAT + self.NC, lock.REG_LOCK_CHG + 4 * max(1, self.NC // 32),
                    lock.REG_LOCK_IEN + 4 * max(1, self.NC // 32), 0x300, 0xFFC]
        for off in ro + unmapped:
            await regs.checked(off, True, 0xFFFF_FFFF)
        for off in RW + [lock.REG_LOCK_CHG, lock.REG_LOCK_IEN, lock.REG_LOCK_CMD]:
            for strobe in (0x0, 0x1, 0x7, 0xE):
                await regs.checked(off, True, 0x1234_5678, strobe)
        for off in RW + [lock.REG_LOCK_IEN]:
            await regs.checked(off, True, 0xFFFF_FFFF)
            await regs.checked(off, False)
            await regs.checked(off, True, 0)
            await regs.checked(off, False)
        for off, val in {**lock.STAGING_RESET, **lock.GLOBAL_RESET}.items():
            await regs.checked(off, True, val)
        assert set(regs.rsp_cycles) == {2}, \
            f"answers {sorted(set(regs.rsp_cycles))} cycles after the request pulse's edge " \
            f"(one cycle after the request: 2 here)"
        await self.commands()
        await self.busy_rules()
        await regs.checked(lock.REG_LOCK_EPOCHS, False)
        for off in range(0, 0x300, 4):
            await regs.checked(off, False)
        self.final()
        self.drop_objection()

    async def refused(self, stg, word):
        for off, val in stg.items():
            await self.regs.checked(off, True, val)
        await self.command(word)
        assert self.regs_model.status == lock.STATUS_REFUSED, f"{word:#x} {stg} not refused"

    async def commands(self):
        nf, nc = self.NF, self.NC
        good = lock.encode_staging(self.params(mode=1, fp=nf - 1))
        for word in (0x005, 0x405, 0xF05, (lock.CMD_WRITE << 8) | nc if nc < 256 else 0x000):
            await self.refused(good, word)
        bad = [
            {lock.REG_STG_CTRL: good[lock.REG_STG_CTRL] & ~0x700 | nf << 8} if nf < 8 else {},
            {lock.REG_STG_CTRL: good[lock.REG_STG_CTRL] | 0x30},
            {lock.REG_STG_SYM: 0x1401}, {lock.REG_STG_SYM: 0x1415},
            {lock.REG_STG_SYM: 0x0014}, {lock.REG_STG_SYM: 0x1514},
            {lock.REG_STG_SYM: 0x1414 | 20 << 16}, {lock.REG_STG_SYM: 0x0A14},
        ]
        for stg in bad:
            if stg:
                await self.refused({**good, **stg}, lock.CMD_WRITE << 8 | 3)
        await self.program(3, **self.params(mode=1, fp=nf - 1, ps=2, corr=-77, cn0_ofs=6139))
        await self.command(lock.CMD_READ << 8 | 3)
        for off in (*lock.STAGING, *range(lock.REG_LOCK_RB, lock.REG_LOCK_RB + 16, 4)):
            await self.regs.checked(off, False)
        await self.send(self.prompt_epochs(3, [(3000, 100)] * 45, fp=nf - 1, ps=2, gen=1))
        await self.regs.checked(lock.REG_STG_CORR, True, 0)
        await self.command(lock.CMD_READ << 8 | 3)
        for off in (*lock.STAGING, *range(lock.REG_LOCK_RB, lock.REG_LOCK_RB + 16, 4)):
            await self.regs.checked(off, False)
        await self.command(lock.CMD_RESET << 8 | 3)
        await self.command(lock.CMD_READ << 8 | 3)
        for off in range(lock.REG_LOCK_RB, lock.REG_LOCK_RB + 16, 4):
            await self.regs.checked(off, False)

    async def busy_rules(self):
        """Right after a command that waits for epochs in flight: a staging write, a second
        LOCK_CMD write, then LOCK_CMD_STATUS. Busy lasts from the first write to that command's
        end, so when the second command was refused (bit 1) both writes were made while busy:
        the staging write must have had SLVERR and no effect, and the status at the end must be
        0x6 (refused, then done by the first command). Seen at least once; otherwise the
        staging write took effect."""
        regs = self.regs
        chans = [c % self.NC for c in range(1, 6)]
        for c in chans:
            await self.program(c, **self.params(mode=0))
        seen = 0
        for attempt in range(40):
            await self.send([ep for c in chans for ep in
                             self.prompt_epochs(c, [(100, 0)] * 3, gen=2,
                                                idx_base=1 + 3 * attempt)], wait=False)
            old = (await regs.access(lock.REG_STG_CORR, False))[0]
            _, err1 = await regs.access(lock.REG_LOCK_CMD, True, lock.CMD_RESET << 8 | 0)
            _, err_stg = await regs.access(lock.REG_STG_CORR, True, old ^ 0x5A5A)
            _, err2 = await regs.access(lock.REG_LOCK_CMD, True, lock.CMD_RESET << 8 | 0)
            assert not err1 and not err2, "a LOCK_CMD write answered SLVERR"
            status, _ = await regs.access(lock.REG_LOCK_CMD_STATUS, False)
            refused = bool(status & lock.STATUS_REFUSED)
            final = await self.wait_cmd()
            now = (await regs.access(lock.REG_STG_CORR, False))[0]
            if refused:
                seen += 1
                assert err_stg, "a staging write while busy was accepted"
                assert final == lock.STATUS_REFUSED | lock.STATUS_DONE, \
                    f"status {final:#x} after a command refused while another ran"
            else:
                assert final == lock.STATUS_DONE, f"status {final:#x} after the command"
            assert now == (old if err_stg else (old ^ 0x5A5A)), \
                f"STG_CORR {now:#x} after a write answered error={err_stg}"
            self.regs_model.staging[lock.REG_STG_CORR] = now
            self.regs_model.status = final
            self.check()
            self.model.reset_state(0)
            await self.drain()
        self.report(f"{seen} of 40 commands behind epochs in flight still busy at the next "
                    f"command")
        assert seen, "busy never observed"
