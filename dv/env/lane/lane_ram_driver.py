"""Driver of the channel state RAM command port of the lane harness (the scheduler's side)."""

from cocotb.triggers import FallingEdge, ReadOnly

from env.lane.lane_cfg import RAM_START


class LaneRamDriver:
    """Offers one chan_ram_cmd_t at a time on ram_cmd_valid_i/ram_cmd_i and waits for the
    handshake; returns the cycle of the handshake (the cycle the command lands). Inputs change
    after a falling edge; the transfer is taken at the next rising edge with ready high."""

    TAKE_CYCLES = 5000

    def __init__(self, dut, types):
        self.dut = dut
        self.types = types
        # Run generation of each channel as the specification gives it: 0 after reset, +1
        # (mod 16) at every start the channel RAM takes.
        self.gen = {}

    async def send(self, op, chan, cfg=None, start=None, shadow=None) -> int:
        dut = self.dut
        word = self.types.ram_cmd.pack({"op": op, "chan": chan, "cfg": cfg or {},
                                        "start": start or {}, "shadow": shadow or {}})
        count = int(dut.ram_cmd_count_o.value)
        dut.ram_cmd_i.value = word
        dut.ram_cmd_valid_i.value = 1
        for _ in range(self.TAKE_CYCLES):
            await ReadOnly()
            ready = int(dut.ram_cmd_ready_o.value)
            await FallingEdge(dut.clk)
            if ready:
                break
        else:
            raise AssertionError(f"RAM command {op} for channel {chan} not taken in "
                                 f"{self.TAKE_CYCLES} cycles")
        dut.ram_cmd_valid_i.value = 0
        assert int(dut.ram_cmd_count_o.value) == count + 1, "RAM command count did not advance"
        if op == RAM_START:
            self.gen[chan] = (self.gen.get(chan, 0) + 1) % 16
        return int(dut.ram_cmd_cycle_o.value)

    async def send_at(self, cycle, op, chan, cfg=None, start=None, shadow=None) -> int:
        """Offer the command from the falling edge before `cycle` (its earliest landing)."""
        from cocotb.triggers import Timer
        from env.lane.lane_cfg import CORE_PERIOD_PS

        now = int(self.dut.cycle_o.value)
        if cycle > now:
            await Timer((cycle - now) * CORE_PERIOD_PS, "ps")
        return await self.send(op, chan, cfg, start, shadow)
