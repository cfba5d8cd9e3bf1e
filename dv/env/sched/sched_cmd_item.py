"""One host channel command for the scheduler harness, with its answer."""

from pyuvm import uvm_sequence_item


class SchedCmdItem(uvm_sequence_item):
    """A host_cmd_t: operation, global channel and the staging values it carries.

    After the driver has run it: answer is "done" or "refused", readback the readback_t fields
    of a READ, taken_cycle and answer_cycle the harness cycles of the transfer and the answer.
    answer_cycles bounds the driver's wait for the answer (None: the driver's own bound);
    settle_cycles is how long the driver watches for a second answer before the next command.
    """

    def __init__(self, name="cmd", op=0, chan=0, cfg=None, start=None, shadow=None,
                 answer_cycles=None, settle_cycles=4):
        super().__init__(name)
        self.op = op
        self.chan = chan
        self.cfg = dict(cfg or {})
        self.start = dict(start or {})
        self.shadow = dict(shadow or {})
        self.answer = None
        self.readback = None
        self.taken_cycle = None
        self.answer_cycle = None
        self.answer_cycles = answer_cycles
        self.settle_cycles = settle_cycles

    def __str__(self):
        return f"cmd op={self.op} chan={self.chan} answer={self.answer}"
