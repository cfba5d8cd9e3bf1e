"""acg_axil_checker accepts legal AXI4-Lite traffic (no false alarm).

cocotbext-axi's AxiLiteMaster and AxiLiteRam talk through the harness ports, with random
back-pressure and idle cycles on every channel; every read must return what was written.
"""

import random

import cocotb
from cocotb.triggers import ClockCycles
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiLiteRam

from axil_violations import SIGNALS
from checker_drive import reset, start_watchdog, zero_inputs
from env.common.signal_view import PortView


def pause_pattern(rng, busy):
    while True:
        yield rng.random() < busy


@cocotb.test()
async def test_axil_checker_legal(dut):
    """Writes and reads with back-pressure pass the checker and read back correctly."""
    rng = random.Random(7)
    start_watchdog(dut.clk_o, 40000)
    zero_inputs(dut, SIGNALS, "s_axil_")
    view = PortView(dut)
    bus = AxiLiteBus.from_prefix(view, "s_axil")
    master = AxiLiteMaster(bus, dut.clk_o, dut.rst_ni, reset_active_level=False)
    ram = AxiLiteRam(bus, dut.clk_o, dut.rst_ni, reset_active_level=False, size=2**12)
    for channel in (master.write_if.aw_channel, master.write_if.w_channel,
                    master.read_if.ar_channel):
        channel.set_pause_generator(pause_pattern(rng, 0.3))
    for channel in (ram.write_if.aw_channel, ram.write_if.w_channel, ram.write_if.b_channel,
                    ram.read_if.ar_channel, ram.read_if.r_channel):
        channel.set_pause_generator(pause_pattern(rng, 0.3))
    await reset(dut, dut.clk_o)
    expected = {}
    for _ in range(60):
        addr = rng.randrange(0, 2**12 // 4) * 4
        data = rng.getrandbits(32)
        await master.write_dword(addr, data)
        expected[addr] = data
    for addr, data in expected.items():
        got = await master.read_dword(addr)
        assert got == data, f"read {addr:#x}: {got:#x}, wrote {data:#x}"
    await ClockCycles(dut.clk_o, 10)
