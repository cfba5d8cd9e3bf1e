"""acg_lock: restarts and enables. Channels tracking a locked signal are restarted mid-run by
an epoch with epoch_idx = 0 (a new START), by a new run generation with the epoch index going
on, by a WRITE and by a RESET command; one is disabled by a WRITE with enable = 0 and enabled
again; a code-timed channel restarted by RESET (not at epoch 0) loses its symbol timing until
its next START; a channel never written gets lock = 0. Checked on the design's outputs directly
(a restart epoch reports only optimistic lock, C/N0 0, no bit sync except a code-timed channel
at epoch 0; a disabled channel's epochs carry lock = 0) and every output bit-exact against the
model."""

import pyuvm

from acg_model import lock
from lock_test_base import LockTestBase

PART = 120


@pyuvm.test()
class LockRestartTest(LockTestBase):
    SEED = 71

    async def run_phase(self):
        self.raise_objection()
        await self.start()
        nc = self.NC
        how = {1 % nc: "epoch_idx", 2 % nc: "gen", 3 % nc: "write", 4 % nc: "reset",
               5 % nc: "disable", 6 % nc: "mode2_reset"}
        never = 7 % nc
        sigs = {}
        for chan, what in how.items():
            sigs[chan] = self.signal(2 * PART, cn0_dbhz=45.0, bit_offset=4, phase0=0.01)
            await self.program(chan, **self.params(sigs[chan], mode=0 if what == "reset" else 2))
        first = [s.epochs(c, gen=4, last_idx=PART) for c, s in sigs.items()]
        first.append(self.prompt_epochs(never, [(3000, 0)] * PART))
        await self.send_channels(first)
        for chan, what in how.items():
            if what == "write":
                await self.program(chan, **self.params(sigs[chan]))
            elif what in ("reset", "mode2_reset"):  # the reset channel runs without timing
                await self.command(lock.CMD_RESET << 8 | chan)
            elif what == "disable":
                await self.program(chan, **self.params(sigs[chan], enable=0))
        second = []
        for chan, what in how.items():
            gen = 5 if what == "gen" else 4
            base = 0 if what == "epoch_idx" else PART
            second.append(sigs[chan].epochs(chan, gen=gen, first_idx=PART, idx_base=base))
        await self.send_channels(second)
        problems = []
        for chan, what in how.items():
            outs = self.outputs(chan)
            before, at = outs[PART - 1][1], outs[PART][1]
            if what == "disable":
                if any(lk != lock.zero_info() for _, lk in outs[PART:]):
                    problems.append("disabled channel: lock fields not 0")
                continue
            if not before["status"] & lock.ST_PESS or not before["cn0"]:
                problems.append(f"{what}: not locked before the restart")
            want = lock.ST_OPT | (lock.ST_SYNC if what == "epoch_idx" else 0)
            if at["status"] != want or at["cn0"] != 0:
                problems.append(f"{what}: restart epoch reports status {at['status']:#x}, "
                                f"C/N0 {at['cn0']}")
            if what == "mode2_reset" and any(lk["status"] & lock.ST_SYNC or lk["sym_end"]
                                             for _, lk in outs[PART:]):
                problems.append("RESET of a code-timed channel: symbol timing kept")
        if any(lk != lock.zero_info() for _, lk in self.outputs(never)):
            problems.append("a channel never written: lock fields not 0")
        # Disabled, then enabled again: its next epoch restarts.
        chan = [c for c, w in how.items() if w == "disable"][0]
        await self.program(chan, **self.params(sigs[chan]))
        await self.send(self.prompt_epochs(chan, [(3000, 0)] * 3, ps=3, gen=4,
                                           idx_base=2 * PART))
        lk = self.outputs(chan)[-3][1]
        if lk["status"] != lock.ST_OPT:
            problems.append(f"enabled again: first epoch status {lk['status']:#x}")
        self.final()
        assert not problems, "; ".join(problems)
        self.drop_objection()
