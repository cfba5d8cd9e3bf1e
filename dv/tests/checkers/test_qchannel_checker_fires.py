"""acg_qchannel_checker fires on an illegal Q-Channel transition.

The violation is chosen by the plusarg +violation=NAME, NAME being the checker assertion that
must fire (qchannel_sequences.VIOLATIONS). The test expects the simulator to stop with a
failure; the test list also requires the assertion's name in the log.
"""

import cocotb
from cocotb.regression import SimFailure
from cocotb.triggers import ClockCycles, FallingEdge

from qchannel_sequences import DEFAULT_RESET_LEVELS, RESET_LEVELS, VIOLATIONS
from checker_drive import drive_levels, start_watchdog


@cocotb.test(expect_error=SimFailure)
async def test_qchannel_checker_fires(dut):
    """Play one illegal sequence; the checker must stop the simulation."""
    name = cocotb.plusargs.get("violation")
    assert name in VIOLATIONS, f"unknown violation {name!r}"
    start_watchdog(dut.clk_o, 2000)
    names = ("qreq_ni", "qaccept_ni", "qdeny_i", "qactive_i")
    for sig, level in zip(names, RESET_LEVELS.get(name, DEFAULT_RESET_LEVELS)):
        getattr(dut, sig).value = level
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_o, 4)
    await FallingEdge(dut.clk_o)
    dut.rst_ni.value = 1
    await drive_levels(dut, names, VIOLATIONS[name])
    await ClockCycles(dut.clk_o, 10)
    # Reaching this line means the checker let the violation pass.
    raise AssertionError(f"the checker did not fire on {name}")
