"""Driver of the host command port of the scheduler harness."""

from cocotb.triggers import FallingEdge, ReadOnly
from pyuvm import ConfigDB, uvm_driver


class SchedHostDriver(uvm_driver):
    """Offers each command on host_cmd_valid_i/host_cmd_i until it is taken, then waits for the
    one answer (done or refused pulse) the interface promises and fills in the item.
    ANSWER_CYCLES covers a STOP answered at the end of the slot in flight: two slots of
    SlotGroupsMax groups (the running one and the one the lane holds) and the path; an item
    may set a tighter bound (answer_cycles) and a shorter watch for a second answer.

    Inputs change after a falling edge; a transfer is taken at the rising edge that follows a
    falling edge where ready was high. ANSWER_CYCLES bounds the wait for the answer.
    """

    ANSWER_CYCLES = 2 * 4096 + 400
    TAKE_CYCLES = 2000

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "dut")
        self.types = ConfigDB().get(self, "", "types")

    async def run_phase(self):
        dut = self.dut
        dut.host_cmd_valid_i.value = 0
        while True:
            item = await self.seq_item_port.get_next_item()
            await self.drive(item)
            self.seq_item_port.item_done()

    async def drive(self, item):
        dut = self.dut
        word = self.types.host_cmd.pack({
            "op": item.op, "chan": item.chan, "cfg": item.cfg, "start": item.start,
            "shadow": item.shadow,
        })
        await FallingEdge(dut.clk)
        done0 = int(dut.cmd_done_o.value)
        refused0 = int(dut.cmd_refused_o.value)
        rb0 = int(dut.readback_count_o.value)
        dut.host_cmd_i.value = word
        dut.host_cmd_valid_i.value = 1
        for _ in range(self.TAKE_CYCLES):
            await ReadOnly()
            ready = int(dut.host_cmd_ready_o.value)
            await FallingEdge(dut.clk)
            if ready:
                break
        else:
            raise AssertionError(f"{item}: host_cmd_ready_o stayed low for {self.TAKE_CYCLES} "
                                 f"cycles")
        item.taken_cycle = int(dut.cycle_o.value) - 1
        dut.host_cmd_valid_i.value = 0
        limit = item.answer_cycles or self.ANSWER_CYCLES
        for _ in range(limit):
            done = int(dut.cmd_done_o.value) - done0
            refused = int(dut.cmd_refused_o.value) - refused0
            if done or refused:
                break
            await FallingEdge(dut.clk)
        else:
            raise AssertionError(f"{item}: no done or refused pulse within {limit} cycles of "
                                 f"its transfer in cycle {item.taken_cycle}")
        # Exactly one answer, and no second one right behind it (the harness also asserts that
        # no answer comes without a command open).
        for _ in range(item.settle_cycles):
            await FallingEdge(dut.clk)
        done = int(dut.cmd_done_o.value) - done0
        refused = int(dut.cmd_refused_o.value) - refused0
        assert done + refused == 1, f"{item}: {done} done and {refused} refused pulses"
        item.answer = "done" if done else "refused"
        item.answer_cycle = int(dut.cmd_answer_cycle_o.value)
        readbacks = int(dut.readback_count_o.value) - rb0
        if item.op == 4 and item.answer == "done":
            assert readbacks == 1, f"{item}: {readbacks} readback pulses for a READ"
            item.readback = self.types.readback.unpack(int(dut.readback_data_o.value))
        else:
            assert readbacks == 0, f"{item}: a readback pulse for a command that is no READ"
