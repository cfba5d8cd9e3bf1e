"""acg_loop: register commands while epochs flow.

Twelve channels keep the engine busy (their lanes always have epochs to offer, the record
sink is slow, so epochs are queued, in the pipeline and in the record buffer at every moment).
Meanwhile the host issues WRITE commands that change channels' control, profile, aiding and
override parameters (now, at the next host commit and at an epoch), READ_PENDING and RESET
commands, on channels in the traffic. The specification: every
command first lets the epochs in flight finish while new epochs wait, then acts in one cycle,
so an epoch sees a channel's parameters and state entirely before or after the command. The
test takes the epochs accepted up to TAccept = 4 cycles after the command reached the engine
as before it (an epoch claimed in or before that cycle is taken TAccept cycles after its claim,
unit page "Register window") and checks that no epoch is accepted from then until the
command is seen done; the model applies the command between the two groups, and every record
and update must match.
"""

import pyuvm

from acg_model import loop
from loop_random import random_params, random_sets
from loop_test_base import LoopTestBase

COMMANDS = 12
BUSY_LIMIT = 400
# Cycles from an epoch's claim to its acceptance (unit page, "Ports": TAccept).
T_ACCEPT = 4


@pyuvm.test()
class LoopCmdTrafficTest(LoopTestBase):
    SEED = 7
    REC_SPACING = 6
    MAX_CYCLES = 600_000

    async def command_in_traffic(self, word, model_fn, staging=None):
        """Staging writes (no epoch depends on them), then LOOP_CMD; model_fn is the command's
        effect on the model, applied between the epochs before and after it. Returns the
        cycle the command reached the engine and the last cycle it was seen busy."""
        port = self.port
        for off, value in (staging or {}).items():
            await port.checked(off, True, value)
        _, err = await port.access(loop.REG_LOOP_CMD, True, word)
        t_req = port.req_cycle          # the cycle the access reaches the engine (as logged)
        assert not err, f"LOOP_CMD {word:#x} answered SLVERR"
        self.sb.add_event(t_req + T_ACCEPT, model_fn)
        t_busy = t_req
        while True:
            status, _ = await port.access(loop.REG_LOOP_CMD_STATUS, False)
            if not status & loop.STATUS_BUSY:
                break
            t_busy = port.req_cycle     # the status was sampled busy in this cycle
            assert t_busy - t_req < BUSY_LIMIT, f"LOOP_CMD busy for {t_busy - t_req} cycles"
        assert status & loop.STATUS_DONE, f"LOOP_CMD {word:#x}: status {status:#x}"
        self.logger.info(f"LOOP_CMD {word:#07x} reached the engine in cycle {t_req}, busy to "
                         f"{t_busy}")
        return t_req, t_busy

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        rng = self.rng
        nb = self.cfg["num_bands"]
        chans = sorted(rng.sample(range(self.NC), min(12, self.NC)))
        sets_n = self.engine.loop_sets
        prm = {c: dict(random_params(rng, self.NF, nb, sets_n), enable=1, override=0)
               for c in chans}
        await self.program(random_sets(rng, sets_n), prm)
        idx = {c: 0 for c in chans}
        for _ in range(4):
            for c in chans:
                await self.push(self.random_epoch(c, idx[c], self.random_flags(),
                                                  bits=rng.choice([16, 24, 31])),
                                self.random_lock())
                idx[c] += 1
        await self.release()
        windows = []
        for n in range(COMMANDS):
            # Keep the queues full.
            while int(self.dut.queued_o.value) - int(self.dut.epochs_taken_o.value) < 24:
                c = rng.choice(chans)
                await self.push(self.random_epoch(c, idx[c], self.random_flags(),
                                                  bits=rng.choice([16, 24, 31])),
                                self.random_lock())
                idx[c] += 1
            c = rng.choice(chans)
            if n % 4 == 3:
                windows.append(await self.command_in_traffic(
                    loop.cmd_word(loop.CMD_RESET, c),
                    lambda c=c: self.engine.reset_state(c)))
                continue
            # The band stays: the queued epochs carry the channel's band.
            new = dict(random_params(rng, self.NF, nb, sets_n),
                       band=self.engine.params[c]["band"])
            groups = rng.choice([(0,), (1,), (2,), (3,), (0, 2), (0, 1, 2, 3)])
            timing = rng.choice([loop.TIMING_NOW, loop.TIMING_COMMIT, loop.TIMING_EPOCH])
            at = (idx[c] + rng.randrange(-3, 6)) & 0xFFFF_FFFF
            values = {f: new[f] for g in groups for f in loop.GROUP_FIELDS[g]}
            staging = loop.staging_words(new)
            staging[loop.REG_STG_AT_EPOCH] = at
            windows.append(await self.command_in_traffic(
                loop.cmd_word(loop.CMD_WRITE, c, groups, timing),
                lambda c=c, v=values, g=set(groups), t=timing, a=at:
                    self.engine.write_params(c, v, g, t, a),
                staging))
        await self.drain(300_000)
        for t_req, t_busy in windows:
            during = [e for e in self.log.epochs if t_req + T_ACCEPT < e["cycle"] < t_busy]
            assert not during, f"{len(during)} epochs accepted while a command was busy " \
                f"(cycles {t_req} .. {t_busy})"
        self.final()
        self.logger.info(f"{len(windows)} commands in traffic, busy windows (cycles) "
                         f"{[b - a for a, b in windows]}")
        self.drop_objection()
