"""Former name of the results-DMA part of the testbench register map: the ring registers and
geometry now live in env/regs/regmap.py (the one register map of the testbench); this module only
re-exports them for files that still import it."""

from env.regs.regmap import *  # noqa: F401,F403
from env.regs.regmap import reg, ctrl_value, epoch_slot_beats, slot_beats  # noqa: F401
