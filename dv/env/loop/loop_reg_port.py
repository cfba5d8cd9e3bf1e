"""Register-window driver of the loop harness: one access at a time on reg_req_valid_i /
reg_req_i, the answer taken from reg_rsp_valid_o / reg_rsp_o, each checked against the
register model (acg_model.loop.LoopRegs) unless the caller checks it itself."""

from __future__ import annotations

from cocotb.triggers import FallingEdge

from acg_model import loop
from env.loop.loop_structs import REG_REQ, REG_RSP

RSP_TIMEOUT_CYCLES = 64
BUSY_TIMEOUT_CYCLES = 400


class LoopRegPort:
    def __init__(self, dut, regs_model: loop.LoopRegs):
        self.dut = dut
        self.model = regs_model
        self.accesses = 0
        self.req_cycle = None      # harness cycle at which the last access was presented

    async def access(self, off, write, wdata=0, wstrb=None):
        """(rdata, error) of one access at window offset off; the strobe defaults to 0xF for a
        write and 0 for a read, as the register file forwards them."""
        if wstrb is None:
            wstrb = 0xF if write else 0
        dut = self.dut
        await FallingEdge(dut.clk)
        count = int(dut.reg_rsp_count_o.value)
        dut.reg_req_i.value = REG_REQ.pack({"addr": loop.LOOP_WINDOW + off, "write": int(write),
                                            "wdata": wdata & 0xFFFF_FFFF, "wstrb": wstrb})
        dut.reg_req_valid_i.value = 1
        self.req_cycle = int(dut.cycle_o.value)
        await FallingEdge(dut.clk)
        dut.reg_req_valid_i.value = 0
        for _ in range(RSP_TIMEOUT_CYCLES):
            if int(dut.reg_rsp_count_o.value) != count:
                break
            await FallingEdge(dut.clk)
        else:
            raise AssertionError(f"no register answer within {RSP_TIMEOUT_CYCLES} cycles "
                                 f"(offset {off:#x})")
        assert int(dut.reg_rsp_count_o.value) == count + 1, "two answers to one access"
        rsp = REG_RSP.unpack(int(dut.reg_rsp_o.value))
        self.accesses += 1
        return rsp["rdata"], bool(rsp["error"])

    async def checked(self, off, write, wdata=0, wstrb=None):
        """An access whose answer must equal the register model's (the model acts too). A read
        the model knows only in part (a state word not yet written since reset: None, or a
        (value, mask) pair of its known bits) is compared where known."""
        if wstrb is None:
            wstrb = 0xF if write else 0
        got = await self.access(off, write, wdata, wstrb)
        want = self.model.access(off, write, wdata, wstrb)
        what = f"{'write' if write else 'read'} {off:#05x}"
        if write or want[0] is None:
            assert got[1] == want[1], f"{what}: error {got[1]}, specification {want[1]}"
        elif isinstance(want[0], tuple):
            value, mask = want[0]
            assert (got[0] & mask, got[1]) == (value, want[1]), \
                f"{what}: ({got[0]:#x}, {got[1]}), specification {value:#x} in mask " \
                f"{mask:#x}, {want[1]}"
        else:
            assert got == (want[0], want[1]), \
                f"{what}: ({got[0]:#x}, {got[1]}), specification ({want[0]:#x}, {want[1]})"
        return got

    async def wait_idle(self):
        """Poll LOOP_CMD_STATUS until busy clears; returns the status word."""
        for _ in range(BUSY_TIMEOUT_CYCLES // 4):
            status, err = await self.access(loop.REG_LOOP_CMD_STATUS, False)
            assert not err, "LOOP_CMD_STATUS read refused"
            if not status & loop.STATUS_BUSY:
                return status
        raise AssertionError(f"LOOP_CMD_STATUS busy for more than {BUSY_TIMEOUT_CYCLES} cycles")

    async def command(self, word):
        """LOOP_CMD write, then wait for the command to finish; the final status must equal the
        model's (done or refused)."""
        _, err = await self.access(loop.REG_LOOP_CMD, True, word)
        assert not err, f"LOOP_CMD write {word:#x} answered SLVERR"
        self.model.access(loop.REG_LOOP_CMD, True, word)
        status = await self.wait_idle()
        want = self.model.status
        assert status == want, f"LOOP_CMD {word:#x}: status {status:#x}, specification {want:#x}"
        return status

    async def write_channel(self, chan, prm, groups=(0, 1, 2, 3), timing=0, at_epoch=None):
        """Staging registers from prm (and STG_AT_EPOCH when given), then WRITE of the groups
        with the timing."""
        words = loop.staging_words(prm)
        for off in loop.PARAM_STAGING:
            await self.checked(off, True, words[off])
        if at_epoch is not None:
            await self.checked(loop.REG_STG_AT_EPOCH, True, at_epoch)
        await self.command(loop.cmd_word(loop.CMD_WRITE, chan, groups, timing))

    async def write_coefs(self, sets: dict):
        """sets: {set: (ten (M, S) pairs, mode bits)}."""
        for s, (pairs, mode) in sets.items():
            for k, (mant, shift) in enumerate(pairs):
                await self.checked(loop.coef_reg(s, k), True, loop.pack_coef(mant, shift))
            await self.checked(loop.mode_reg(s), True, mode)

    async def read_state(self, chan):
        """READ command; returns LOOP_RB0..15 (each checked against the model)."""
        await self.command(loop.cmd_word(loop.CMD_READ, chan))
        return [(await self.checked(loop.REG_LOOP_RB + 4 * k, False))[0]
                for k in range(loop.LOOP_RB_WORDS)]
